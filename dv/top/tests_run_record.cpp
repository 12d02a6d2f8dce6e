// Guard log faults held at their sites: no good RESULT code without a record of a run that ended
#include <cstdio>
#include <functional>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "Vuvl_top.h"
#include "seq_probe.h"
#include "tests.h"

namespace uvl {

namespace {

// Design names, for injection only
constexpr char kLogLogged[] = "top.uvl_top.u_guard.u_log.log_logged_q";
constexpr char kLogEnding[] = "top.uvl_top.u_guard.u_log.log_ending_q";
constexpr char kRailBCause[] = "top.uvl_top.u_guard.u_log.u_rail_b.rail_cause_q";
constexpr char kRailBError[] = "top.uvl_top.u_guard.u_log.u_rail_b.rail_error_q";
constexpr char kGuardLog[] = "top.uvl_top.u_guard.guard_access_log";
constexpr char kLogRunning[] = "top.uvl_top.u_guard.u_log.log_running_q";
// The two forms of the run-ended record, form B complemented
constexpr char kRecordFormA[] = "top.uvl_top.u_guard.u_log.log_record_q";
constexpr char kRecordFormB[] = "top.uvl_top.u_guard.u_shadow.shadow_record_inv_q";
constexpr char kIsolState[] = "top.uvl_top.u_isol.state_q";
constexpr int kIsolStateWidth = 16;
constexpr int kIsolIdleBit = 0;

// log_t of the package, lowest field first: error, signature, the retry
// counts, the interval classes, cause, result, safe_hold, run_lock
constexpr int kResultFieldBits = 4;
constexpr int kLogResultBit = 1 + 64 + 2 * kMaxIntervals + kResultFieldBits * kMaxIntervals + 32;
constexpr int kLogWidth = kLogResultBit + kResultFieldBits + 2;

// RESULT leaves running at most GUARD_IDLE_CYCLES + 2 cycles after the
// sequencer and the isolation unit are both idle
constexpr uint64_t kIdleBound = 32 + 2;
// The controller leaves reset two edges after rst_n rises
constexpr uint64_t kResetSyncEdges = 2;
// How long a test waits past that bound before it calls the run unended
constexpr uint64_t kUnendedWait = 4096;

bool good_code(uint32_t code) {
  return code == uint32_t(kResultPass) || code == uint32_t(kResultIntermittent) ||
         code == uint32_t(kResultComplete);
}

bool pair_says_error(Harness& h) { return h.safe_err_p() && !h.safe_err_n(); }

void print_log(Harness& h, const char* when, const Log& log) {
  std::printf("%s: RESULT 0x%02x CAUSE 0x%06x STATUS 0x%08x error pair (%d, %d)\n", when,
              log.result, log.cause, log.status, int(h.safe_err_p()), int(h.safe_err_n()));
}

// A design variable held through its force controls until released
class SiteForce {
 public:
  SiteForce(Harness& h, std::string path) : h_(h), path_(std::move(path)) {}

  bool found() {
    width_ = h_.signal_width(path_);
    if (width_ > 0 && h_.signal_exists(path_ + "__VforceEn") &&
        h_.signal_exists(path_ + "__VforceVal"))
      return true;
    h_.error("test setup: " + path_ + " with its force controls not found");
    return false;
  }

  int width() const { return width_; }

  bool hold_bit(int bit, bool level) {
    std::vector<uint32_t> enable, value;
    if (!h_.read_signal(path_ + "__VforceEn", enable) ||
        !h_.read_signal(path_ + "__VforceVal", value) || bit < 0 || bit >= width_) {
      h_.error("could not force bit " + std::to_string(bit) + " of " + path_);
      return false;
    }
    uint32_t mask = 1u << (bit % 32);
    size_t word = size_t(bit / 32);
    enable[word] |= mask;
    value[word] = level ? value[word] | mask : value[word] & ~mask;
    bool done = h_.write_signal(path_ + "__VforceVal", value) &&
                h_.write_signal(path_ + "__VforceEn", enable);
    if (!done) h_.error("could not force " + path_);
    return done;
  }

  bool hold_all(bool level) {
    bool done = true;
    for (int bit = 0; bit < width_; ++bit) done = hold_bit(bit, level) && done;
    return done;
  }

  void release() {
    std::vector<uint32_t> zero(size_t((width_ + 31) / 32), 0);
    if (!h_.write_signal(path_ + "__VforceEn", zero)) h_.error("could not release " + path_);
  }

 private:
  Harness& h_;
  std::string path_;
  int width_ = 0;
};

// Every RESULT read of a test goes through here. It reports a good code and
// a RESULT still running past the bound after both units went idle, and
// watches the error pair once armed.
class Watch {
 public:
  explicit Watch(Harness& h) : h_(h) {
    h_.cycle_watch = [this] { step(); };
  }
  ~Watch() { h_.cycle_watch = nullptr; }

  bool found() {
    if (h_.signal_width(kSeqState) == kSeqStateWidth &&
        h_.signal_width(kIsolState) == kIsolStateWidth)
      return true;
    h_.error(std::string("test setup: ") + kSeqState + " or " + kIsolState + " not found");
    return false;
  }

  bool both_idle() const { return idle_since_ != 0; }
  uint64_t idle_since() const { return idle_since_; }
  uint64_t good_reads() const { return good_reads_; }
  // For a fault-free run, whose pass is right
  void allow_good(bool allow) { allow_good_ = allow; }
  // Also checks the RESULT field of the guard's output to the register file
  // in every cycle, for a test that does not force it
  void watch_output() { output_ = true; }

  uint32_t result(const char* when) {
    uint64_t setup = h_.cycle();
    uint32_t value = h_.read(kRegResult);
    uint32_t code = result_code(value);
    if (result_code(last_) == uint32_t(kResultRunning) && code != uint32_t(kResultRunning) &&
        !left_running_)
      left_running_ = setup;
    last_ = value;
    if (good_code(code) && !allow_good_) {
      ++good_reads_;
      if (reported_.insert(when).second)
        h_.error(std::string("RESULT read ") + hex(value) + " " + when + ", setup after edge " +
                 std::to_string(setup));
    }
    if (code == uint32_t(kResultRunning) && idle_since_ && setup >= idle_since_ + kIdleBound &&
        !late_reported_) {
      late_reported_ = true;
      h_.error("RESULT still running with setup after edge " + std::to_string(setup) +
               ", both units idle since edge " + std::to_string(idle_since_));
    }
    return value;
  }

  uint32_t last() const { return last_; }
  // Setup edge of the first read that found RESULT no longer running
  uint64_t left_running() const { return left_running_; }
  void new_run() {
    left_running_ = 0;
    late_reported_ = false;
  }
  void print_end() const {
    std::printf("both units idle from edge %llu, RESULT no longer running at the read after edge "
                "%llu\n",
                (unsigned long long)idle_since_, (unsigned long long)left_running_);
  }

  // From here on the error pair must stay at (1, 0)
  void arm_pair() {
    pair_armed_ = true;
    pair_dropped_ = 0;
  }
  void disarm_pair() { pair_armed_ = false; }
  uint64_t pair_dropped() const { return pair_dropped_; }

 private:
  void step() {
    reset_free_ = h_.pins().rst_n ? reset_free_ + 1 : 0;
    bool idle = reset_free_ > kResetSyncEdges && seq_idle(h_) &&
                bit_of_signal(h_, kIsolState, kIsolIdleBit);
    if (!idle) idle_since_ = 0;
    if (idle && !idle_since_) idle_since_ = h_.cycle();
    if (pair_armed_ && !pair_says_error(h_) && !pair_dropped_) pair_dropped_ = h_.cycle();
    if (output_ && !allow_good_ && !output_reported_) {
      std::vector<uint32_t> words;
      if (!h_.read_signal(kGuardLog, words) || int(words.size() * 32) < kLogWidth) {
        h_.error(std::string("test setup: ") + kGuardLog + " not readable");
        output_reported_ = true;
        return;
      }
      uint32_t code = 0;
      for (int bit = 0; bit < kResultFieldBits; ++bit) {
        int index = kLogResultBit + bit;
        code |= (words[size_t(index / 32)] >> (index % 32) & 1) << bit;
      }
      if (good_code(code)) {
        output_reported_ = true;
        h_.error("the guard's RESULT output read " + hex(code) + " at edge " +
                 std::to_string(h_.cycle()));
      }
    }
  }

  Harness& h_;
  uint64_t idle_since_ = 0;
  uint64_t good_reads_ = 0;
  std::set<std::string> reported_;  // the first good read of each phase
  bool late_reported_ = false;
  bool allow_good_ = false;
  bool output_ = false;
  bool output_reported_ = false;
  uint64_t reset_free_ = 0;
  uint64_t left_running_ = 0;
  uint32_t last_ = 0;
  bool pair_armed_ = false;
  uint64_t pair_dropped_ = 0;
};

// A fault held from power-up is placed one edge into the power-on reset,
// because the harness counts an upset from a nonzero cycle
void mark_power_up_upset(Harness& h) {
  h.tick();
  h.mark_upset();
}

bool released(Harness& h) {
  return !h.rh_req() && !h.clamp_en() && !h.scan_en() && h.q_reqn() == (1u << kNumQPorts) - 1;
}

// Reads RESULT until it has left running with both units idle and the
// partition released, or gives up kUnendedWait cycles after both went idle
// or at the deadline. True when the run ended.
bool watch_run_end(Harness& h, Watch& watch, uint64_t max_cycles,
                   const std::function<void()>& between = nullptr) {
  uint64_t deadline = h.cycle() + max_cycles;
  while (h.cycle() < deadline) {
    uint32_t code = result_code(watch.result("in the run"));
    if (code != uint32_t(kResultRunning) && watch.both_idle() && released(h)) return true;
    if (watch.both_idle() && h.cycle() > watch.idle_since() + kUnendedWait) break;
    if (between) between();
  }
  uint32_t cause = h.read(kRegCause);
  h.error("run did not end: RESULT " + hex(watch.last()) + " CAUSE " + hex(cause) +
          (watch.left_running() ? ", RESULT left running after edge " +
                                      std::to_string(watch.left_running())
                                : std::string()) +
          ", rh_req risen " + std::to_string(h.rh_req_rise_count) + " times (first at edge " +
          std::to_string(h.rh_req_rise_cycle) + "), both units idle " +
          (watch.both_idle() ? "since edge " + std::to_string(watch.idle_since()) : "never") +
          ", rh_req " + std::to_string(h.rh_req()) + " clamp_en " + std::to_string(h.clamp_en()));
  return false;
}

// Reads RESULT a number of times outside a run, then STATUS. A log that
// holds a result must block START. Returns the last RESULT.
uint32_t check_idle_log(Harness& h, Watch& watch, const char* when, int reads = 24) {
  for (int n = 0; n < reads; ++n) watch.result(when);
  uint32_t result = watch.result(when);
  uint32_t status = h.read(kRegStatus);
  uint32_t again = watch.result(when);
  std::printf("%s: RESULT 0x%02x CAUSE 0x%06x STATUS 0x%08x error pair (%d, %d)\n", when, result,
              h.read(kRegCause), status, int(h.safe_err_p()), int(h.safe_err_n()));
  if (result == again)
    expect_eq(h, (std::string(when) + ": STATUS.START_BLOCKED").c_str(),
              status & kStatusStartBlocked, result_code(result) ? kStatusStartBlocked : 0);
  if (result_code(again)) {
    uint64_t quiesces = h.quiesce_count;
    if (!h.apb(true, kRegCtrl, kCtrlStart).slverr)
      h.error(std::string("START accepted with RESULT ") + hex(again) + " " + when);
    h.ticks(8);
    expect_eq(h, "q_reqn falls after a refused START", h.quiesce_count, quiesces);
  }
  return again;
}

// Two-interval runs of four patterns of L = 16
constexpr int kLength = 16;
constexpr int kIntervals = 2;
constexpr int kPatterns = 4;
constexpr uint64_t kRunCycles = 40000;

RunSpec pass_spec(uint64_t seed) {
  std::mt19937_64 rng(seed);
  RunSpec spec = basic_spec(kLength, kIntervals, kPatterns, seed);
  make_records(spec, rng);
  return spec;
}

// A stuck-at fault of the partition on an open chain, for which the model
// predicts a fail
RunSpec fail_spec(uint64_t seed) {
  std::mt19937_64 rng(seed);
  RunSpec spec = basic_spec(kLength, kIntervals, kPatterns, seed);
  make_records(spec, rng);
  for (int attempt = 0; attempt < 64; ++attempt) {
    Fault fault{Fault::Kind(rng() % 2), int(rng() % kNumChains), int(rng() % kLength), 0, 1 << 30};
    bool masked = false;
    for (auto& record : spec.records) masked = masked || bit_of(record.mask, fault.chain);
    if (masked) continue;
    spec.faults = {fault};
    if (predict(spec.cfg, spec.records, faulty(spec)).result == kResultFail) break;
  }
  return spec;
}

bool expect_model_result(Harness& h, const RunSpec& spec, int result) {
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  if (p.result == result) return true;
  h.error("test setup: the model predicts RESULT " + hex(uint32_t(p.result)) + ", not " +
          hex(uint32_t(result)));
  return false;
}

// The end of a run that a forced fault has left: the handoff complete, the
// partition released and no good code at any read
Log expect_handoff_end(Harness& h, Watch& watch, const char* what) {
  h.ticks(16);
  Log log = read_log(h);
  print_log(h, what, log);
  if (good_code(result_code(watch.result("after the run"))))
    h.error(std::string(what) + ": a good code after the run");
  expect_eq(h, "rh_req rises", h.rh_req_rise_count, 1);
  if (!h.handoff_done) h.error(std::string(what) + ": reset handoff did not complete");
  expect_idle_outputs(h);
  return log;
}

// A partition fault run with the site forced from power-up: no good code
// after power-up, after LOG_CLEAR, in the run or after it. A log that a
// fault leaves holding a result blocks START, and the case then ends there.
struct CaseEnd {
  uint32_t power_up = 0;
  uint32_t cleared = 0;
  uint32_t final_result = 0;
  bool ran = false;
  bool pair_clear_at_power_up = false;
};

CaseEnd run_power_up_case(Harness& h, const RunSpec& spec, SiteForce& site, int bit, bool level) {
  CaseEnd end;
  Watch watch(h);
  if (!watch.found() || !site.found()) return end;
  watch.watch_output();
  load_image(h, spec);
  mark_power_up_upset(h);
  bool held = bit < 0 ? site.hold_all(level) : site.hold_bit(bit, level);
  if (!held) return end;
  h.power_on_reset();
  end.pair_clear_at_power_up = !h.safe_err_p() && h.safe_err_n();
  end.power_up = check_idle_log(h, watch, "after power-up");

  if (h.apb(true, kRegCtrl, kCtrlLogClear).slverr) h.error("LOG_CLEAR refused with no run");
  h.ticks(4);
  end.cleared = check_idle_log(h, watch, "after LOG_CLEAR");
  if (result_code(end.cleared)) return end;

  configure(h, spec);
  h.begin_run();
  if (h.apb(true, kRegCtrl, kCtrlStart).slverr) {
    h.error("START refused with RESULT 0");
    return end;
  }
  end.ran = true;
  if (!watch_run_end(h, watch, kRunCycles)) return end;
  Log log = expect_handoff_end(h, watch, "after the run");
  end.final_result = log.result;
  return end;
}

// The log's logged flag held at 1 from power-up

int test_run_record_logged_stuck(const TestContext& t) {
  RunSpec spec = fail_spec(t.seed);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  if (!expect_model_result(h, spec, kResultFail)) return h.errors();
  SiteForce logged(h, kLogLogged);
  CaseEnd end = run_power_up_case(h, spec, logged, -1, true);
  std::printf("logged flag at 1: RESULT 0x%02x after power-up, 0x%02x after LOG_CLEAR, run %s, "
              "0x%02x after it\n",
              end.power_up, end.cleared, end.ran ? "started" : "not started", end.final_result);
  return h.errors();
}

// The same flag held at 1 from the edge after an accepted START, through a
// partition fault run that a log held from power-up never reaches

int test_run_record_logged_in_run(const TestContext& t) {
  RunSpec spec = fail_spec(t.seed);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  if (!expect_model_result(h, spec, kResultFail)) return h.errors();
  Watch watch(h);
  SiteForce logged(h, kLogLogged);
  if (!watch.found() || !logged.found()) return h.errors();
  watch.watch_output();
  begin(h, spec);
  h.mark_upset();
  if (!logged.hold_all(true)) return h.errors();
  std::printf("logged flag held at 1 from edge %llu\n", (unsigned long long)h.cycle());
  if (!watch_run_end(h, watch, kRunCycles)) return h.errors();
  watch.print_end();
  Log log = expect_handoff_end(h, watch, "after the run");
  if (result_code(log.result) == uint32_t(kResultNone))
    h.error("the run left RESULT 0 with a fail to report");
  if (h.apb(true, kRegCtrl, kCtrlLogClear).slverr) h.error("LOG_CLEAR refused after the run");
  h.ticks(4);
  check_idle_log(h, watch, "after LOG_CLEAR");
  return h.errors();
}

// Rail B's error flop and cause flops held from power-up, each alone.
// The case line says whether the error pair read clear with a result in the
// log, as in the self-fault campaign's second wrong pass.

struct RailCase {
  const char* path;
  int bit;  // -1 for every bit
  bool level;
};

int run_rail_cases(const TestContext& t, const std::vector<RailCase>& cases) {
  RunSpec spec = fail_spec(t.seed);
  int errors = 0, good_at_power_up = 0, clear_pair_with_result = 0;
  for (const RailCase& one : cases) {
    std::string name = std::string(one.path).substr(std::string(one.path).rfind('.') + 1) +
                       (one.bit < 0 ? "" : "[" + std::to_string(one.bit) + "]");
    std::printf("--- %s%s held at %d\n", name.c_str(), one.bit < 0 ? " (every bit)" : "",
                int(one.level));
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    h.strict_timing = false;
    if (!expect_model_result(h, spec, kResultFail)) return h.errors();
    SiteForce site(h, one.path);
    CaseEnd end = run_power_up_case(h, spec, site, one.bit, one.level);
    if (good_code(result_code(end.power_up))) ++good_at_power_up;
    if (end.pair_clear_at_power_up && result_code(end.power_up)) ++clear_pair_with_result;
    std::printf("case %s at %d: RESULT 0x%02x after power-up with the pair %s, 0x%02x after "
                "LOG_CLEAR, run %s, 0x%02x after it%s\n",
                name.c_str(), int(one.level), end.power_up,
                end.pair_clear_at_power_up ? "clear" : "set", end.cleared,
                end.ran ? "started" : "not started", end.final_result,
                h.errors() ? " (failing case)" : "");
    errors += h.errors();
  }
  std::printf("%zu cases, %d with a good code after power-up, %d with a result and the pair "
              "clear after power-up\n",
              cases.size(), good_at_power_up, clear_pair_with_result);
  return errors;
}

int test_run_record_rail_b_error(const TestContext& t) {
  return run_rail_cases(t, {{kRailBError, -1, false},
                            {kRailBError, -1, true},
                            {kRailBCause, -1, false},
                            {kRailBCause, -1, true}});
}

int test_run_record_rail_b_cause_bits(const TestContext& t) {
  std::vector<RailCase> cases;
  for (int bit = 0; bit < 32; ++bit)
    for (bool level : {false, true}) cases.push_back({kRailBCause, bit, level});
  return run_rail_cases(t, cases);
}

// The log's ending flop held at 0 through a passing run, as its reset
// pin stuck in reset would. RESULT must leave running within the bound after
// both units are idle and read BIST fault with cause 21, which LOG_CLEAR
// logs again and which blocks START until rst_n. A second run with the fault
// still held ends the same way, and once the site is released and rst_n has
// cleared the log a run passes.

Log expect_run_record_fault(Harness& h, Watch& watch, const char* what) {
  Log log = expect_handoff_end(h, watch, what);
  expect_eq(h, "RESULT", log.result & (kResultCodeMask | kResultError), kResultBistFault | kResultError);
  expect_eq(h, "CAUSE bit 21", log.cause & kCauseRunRecord, kCauseRunRecord);
  expect_eq(h, "abort causes", log.cause & kAbortCauses, 0);
  expect_eq(h, "STATUS.ERROR", log.status & kStatusError, kStatusError);
  expect_error_pair(h, true);
  return log;
}

void expect_cause_kept(Harness& h, Watch& watch, const Log& before, uint32_t held,
                       const char* what) {
  watch.arm_pair();
  for (int round = 0; round < 2; ++round) {
    if (h.apb(true, kRegCtrl, kCtrlLogClear).slverr) h.error("LOG_CLEAR refused after the run");
    h.ticks(2);
    Log log = read_log(h);
    print_log(h, what, log);
    LogImage image;
    image.result = int(result_code(before.result));
    image.cause = before.cause;
    image.error = (before.status & kStatusError) != 0;
    LogImage expected = log_clear(image, held, false);
    expect_eq(h, "RESULT after LOG_CLEAR", result_code(log.result), uint32_t(expected.result));
    expect_eq(h, "CAUSE after LOG_CLEAR", log.cause, expected.cause);
    expect_eq(h, "STATUS.ERROR after LOG_CLEAR", (log.status & kStatusError) != 0,
              expected.error);
    expect_eq(h, "STATUS.START_BLOCKED after LOG_CLEAR", log.status & kStatusStartBlocked,
              kStatusStartBlocked);
    if (!h.apb(true, kRegCtrl, kCtrlStart).slverr) {
      // The run that started is left to the rst_n that follows
      h.error(std::string("START accepted ") + what);
      break;
    }
    h.ticks(200);
  }
  if (watch.pair_dropped())
    h.error("error pair back at (0, 1) at cycle " + std::to_string(watch.pair_dropped()));
  watch.disarm_pair();
}

void pulse_rst_n(Harness& h) {
  h.set_rst_n(false);
  h.ticks(4);
  h.resetctl = ResetControllerModel{};
  h.set_rst_n(true);
  h.ticks(4);
}

// A fault-free run after rst_n, with RESULT read all through it, as the
// last step of a test
void expect_passing_run(Harness& h, Watch& watch, const RunSpec& spec) {
  expect_eq(h, "RESULT after rst_n", h.read(kRegResult), 0);
  expect_error_pair(h, false);
  configure(h, spec);
  start(h);
  // This run ends the test, so its pass stays allowed to the end
  watch.allow_good(true);
  watch.new_run();
  if (!watch_run_end(h, watch, kRunCycles)) return;
  watch.print_end();
  h.ticks(16);
  Log log = read_log(h);
  print_log(h, "after the run from rst_n", log);
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  expect_prediction(h, log, p);
  expect_idle_outputs(h);
  if (!h.handoff_done) h.error("reset handoff of the run after rst_n did not complete");
}

int test_run_record_ending_reset_pin(const TestContext& t) {
  RunSpec spec = pass_spec(t.seed);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  if (!expect_model_result(h, spec, kResultPass)) return h.errors();
  Watch watch(h);
  SiteForce ending(h, kLogEnding);
  if (!watch.found() || !ending.found()) return h.errors();
  watch.watch_output();
  load_image(h, spec);
  mark_power_up_upset(h);
  if (!ending.hold_all(false)) return h.errors();
  h.power_on_reset();

  for (int run = 0; run < 2; ++run) {
    std::printf("--- %s run with the ending flop held at 0\n", run ? "second" : "first");
    configure(h, spec);
    watch.new_run();
    start(h);
    if (!watch_run_end(h, watch, kRunCycles)) return h.errors();
    watch.print_end();
    Log log = expect_run_record_fault(h, watch, "after the run");
    expect_cause_kept(h, watch, log, kCauseRunRecord, "after LOG_CLEAR");
    pulse_rst_n(h);
  }

  std::printf("--- ending flop released, rst_n, fault-free run\n");
  ending.release();
  pulse_rst_n(h);
  h.clear_upset();
  expect_passing_run(h, watch, spec);
  return h.errors();
}

// The ending flop held at 1, from power-up and from the second window,
// through a partition fault run

int run_ending_high(const TestContext& t, bool from_power_up) {
  RunSpec spec = fail_spec(t.seed);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  if (!expect_model_result(h, spec, kResultFail)) return h.errors();
  SiteForce ending(h, kLogEnding);
  if (from_power_up) {
    CaseEnd end = run_power_up_case(h, spec, ending, -1, true);
    std::printf("ending flop at 1 from power-up: RESULT 0x%02x after power-up, 0x%02x after "
                "LOG_CLEAR, run %s, 0x%02x after it\n",
                end.power_up, end.cleared, end.ran ? "started" : "not started", end.final_result);
    return h.errors();
  }
  Watch watch(h);
  if (!watch.found() || !ending.found()) return h.errors();
  watch.watch_output();
  begin(h, spec);
  while (h.shifts_this_run < uint64_t(kLength * 3 / 2) && h.cycle() < kRunCycles)
    watch.result("before the fault");
  h.mark_upset();
  if (!ending.hold_all(true)) return h.errors();
  std::printf("ending flop held at 1 from edge %llu\n", (unsigned long long)h.cycle());
  if (!watch_run_end(h, watch, kRunCycles)) return h.errors();
  watch.print_end();
  Log log = expect_handoff_end(h, watch, "after the run");
  if (result_code(log.result) == uint32_t(kResultNone))
    h.error("the run left RESULT 0 with a fail to report");
  return h.errors();
}

int test_run_record_ending_high_power_up(const TestContext& t) { return run_ending_high(t, true); }
int test_run_record_ending_high_mid_run(const TestContext& t) { return run_ending_high(t, false); }

// Each RESULT bit of the guard's output to the register file held at 0
// and at 1 from the START of a partition fault run. Between the RESULT
// reads, a configuration write of DROOP's own value and a START are tried
// all through the run. Both must be refused until the isolation sequence has
// ended, and the guard's own log (CAUSE and the error pair) stays right.

int test_run_record_result_field(const TestContext& t) {
  RunSpec spec = fail_spec(t.seed);
  const RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  int errors = 0;
  for (int bit = 0; bit < kResultFieldBits; ++bit)
    for (bool level : {false, true}) {
      std::printf("--- RESULT bit %d of the guard's output held at %d\n", bit, int(level));
      Harness h(t.argc, t.argv, t.seed, faulty(spec));
      h.strict_timing = false;
      if (!expect_model_result(h, spec, kResultFail)) return h.errors();
      Watch watch(h);
      SiteForce field(h, kGuardLog);
      if (!watch.found() || !field.found()) return h.errors();
      if (field.width() != kLogWidth) {
        h.error("test setup: " + std::string(kGuardLog) + " is " + std::to_string(field.width()) +
                " bits, log_t is " + std::to_string(kLogWidth));
        return h.errors();
      }
      load_image(h, spec);
      h.power_on_reset();
      configure(h, spec);
      const uint64_t quiesces = h.quiesce_count + 1;
      start(h);
      h.mark_upset();
      if (!field.hold_bit(kLogResultBit + bit, level)) return h.errors();

      int writes = 0, starts = 0, accepted_writes = 0, accepted_starts = 0;
      auto requests = [&] {
        bool in_run = !watch.both_idle() || !released(h);
        ApbResult write = h.apb(true, kRegDroop, spec.droop);
        ++writes;
        if (in_run && !write.slverr && !accepted_writes++)
          h.error("DROOP write accepted in the run, edge " + std::to_string(h.cycle()));
        if (writes % 8) return;
        in_run = !watch.both_idle() || !released(h);
        ApbResult go = h.apb(true, kRegCtrl, kCtrlStart);
        ++starts;
        if (in_run && !go.slverr && !accepted_starts++)
          h.error("START accepted in the run, edge " + std::to_string(h.cycle()));
      };
      bool ended = watch_run_end(h, watch, kRunCycles, requests);
      std::printf("%d DROOP writes and %d STARTs tried in the run, %d and %d accepted\n", writes,
                  starts, accepted_writes, accepted_starts);
      expect_eq(h, "q_reqn falls", h.quiesce_count, quiesces);
      if (ended) {
        Log log = expect_handoff_end(h, watch, "after the run");
        expect_eq(h, "DROOP", h.read(kRegDroop), spec.droop);
        expect_eq(h, "CAUSE", log.cause, p.cause);
        expect_eq(h, "STATUS.ERROR", log.status & kStatusError, kStatusError);
        expect_error_pair(h, true);
      }
      if (h.errors()) std::printf("failing case: bit %d held at %d\n", bit, int(level));
      errors += h.errors();
    }
  return errors;
}

// tp_en changed in mid-interval, at an edge that is no commit. The run
// ends as a BIST fault with cause 19, which LOG_CLEAR logs again, with the
// error pair held and START refused, until rst_n. The change can also leave
// tp_en unequal to the guard's copy of the word, another part of cause 19,
// so this test does not tell the parts apart.

int test_run_record_tp_change_held(const TestContext& t) {
  RunSpec spec = pass_spec(t.seed);
  std::mt19937_64 rng(t.seed + 1);
  std::vector<uint16_t> words = changing_words(kIntervals, rng);
  for (int i = 0; i < kIntervals; ++i) spec.records[size_t(i)].tp_word = words[size_t(i)];
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  if (!expect_model_result(h, spec, kResultPass)) return h.errors();
  Watch watch(h);
  if (!watch.found()) return h.errors();
  watch.watch_output();
  if (!h.signal_exists(kSeqTpFlop)) {
    h.error(std::string("test setup: ") + kSeqTpFlop + " not found");
    return h.errors();
  }
  begin(h, spec);
  if (!h.wait_for([&] { return h.shifts_this_run >= uint64_t(kLength * 3 / 2); }, 20000,
                  "second window"))
    return h.errors();
  expect_eq(h, "tp_en before the change", h.tp_en(), words[0]);
  uint16_t changed = uint16_t(words[0] ^ (1u << (rng() % kTpGroups)));
  if (!changed) changed = uint16_t(~words[0]);
  h.tp_monitor.tp_en_forced = true;
  h.mark_upset();
  if (!h.write_signal(kSeqTpFlop, {changed})) {
    h.error("could not write the tp_en flop");
    return h.errors();
  }
  uint64_t change = h.cycle();
  h.tick();
  std::printf("tp_en 0x%04x to 0x%04x after edge %llu\n", words[0], changed,
              (unsigned long long)change);
  expect_eq(h, "tp_en after the change", h.tp_en(), changed);
  if (!watch_run_end(h, watch, kRunCycles)) return h.errors();
  long long cycles = (long long)(h.rh_req_rise_cycle - change);
  std::printf("change after edge %llu, rh_req at %llu\n", (unsigned long long)change,
              (unsigned long long)h.rh_req_rise_cycle);
  metric("bist_fault_to_rh_req_cycles", cycles);
  if (cycles > (long long)kHandoffBound) h.error("BIST fault to rh_req over 256 cycles");
  Log log = expect_handoff_end(h, watch, "after the run");
  expect_eq(h, "RESULT", log.result & (kResultCodeMask | kResultError), kResultBistFault | kResultError);
  expect_eq(h, "CAUSE bit 19", log.cause & kCauseTestPoint, kCauseTestPoint);
  expect_eq(h, "abort causes", log.cause & kAbortCauses, 0);
  expect_error_pair(h, true);
  expect_cause_kept(h, watch, log, kCauseTestPoint, "after LOG_CLEAR");

  std::printf("--- rst_n, the same run\n");
  pulse_rst_n(h);
  h.clear_upset();
  h.tp_monitor.tp_en_forced = false;
  expect_passing_run(h, watch, spec);
  return h.errors();
}

// Each form of the run-ended record held alone. Held set from
// power-up it disagrees with the other form at once, which is logged with no
// run and no handoff. Held clear through a passing run it disagrees at the
// run's end. Either way RESULT reads BIST fault with cause 21, never a good
// code, and the cause is kept until rst_n.

Log wait_idle_fault(Harness& h, Watch& watch, const char* what) {
  uint64_t deadline = h.cycle() + 256;
  while (!result_code(watch.result(what)) && h.cycle() < deadline) {
  }
  h.ticks(4);
  Log log = read_log(h);
  print_log(h, what, log);
  expect_eq(h, "RESULT", log.result & (kResultCodeMask | kResultError), kResultBistFault | kResultError);
  expect_eq(h, "CAUSE bit 21", log.cause & kCauseRunRecord, kCauseRunRecord);
  expect_eq(h, "abort causes", log.cause & kAbortCauses, 0);
  expect_eq(h, "STATUS.START_BLOCKED", log.status & kStatusStartBlocked, kStatusStartBlocked);
  expect_error_pair(h, true);
  expect_eq(h, "q_reqn falls", h.quiesce_count, 0);
  expect_eq(h, "rh_req rises", h.rh_req_rise_count, 0);
  return log;
}

int run_form_stuck(const TestContext& t, const char* path, bool level, bool set) {
  RunSpec spec = pass_spec(t.seed);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  if (!expect_model_result(h, spec, kResultPass)) return h.errors();
  Watch watch(h);
  SiteForce form(h, path);
  if (!watch.found() || !form.found()) return h.errors();
  watch.watch_output();
  load_image(h, spec);
  mark_power_up_upset(h);
  if (!form.hold_all(level)) return h.errors();
  h.power_on_reset();
  std::printf("--- %s held at %d (%s) from power-up\n", path, int(level), set ? "set" : "clear");

  Log log;
  if (set) {
    log = wait_idle_fault(h, watch, "with no run");
  } else {
    configure(h, spec);
    start(h);
    if (!watch_run_end(h, watch, kRunCycles)) return h.errors();
    watch.print_end();
    log = expect_run_record_fault(h, watch, "after the run");
  }
  expect_cause_kept(h, watch, log, kCauseRunRecord, "after LOG_CLEAR");

  std::printf("--- released, rst_n, fault-free run\n");
  form.release();
  pulse_rst_n(h);
  h.clear_upset();
  expect_passing_run(h, watch, spec);
  return h.errors();
}

int test_run_record_form_a_set(const TestContext& t) {
  return run_form_stuck(t, kRecordFormA, true, true);
}
int test_run_record_form_a_clear(const TestContext& t) {
  return run_form_stuck(t, kRecordFormA, false, false);
}
int test_run_record_form_b_set(const TestContext& t) {
  return run_form_stuck(t, kRecordFormB, false, true);
}
int test_run_record_form_b_clear(const TestContext& t) {
  return run_form_stuck(t, kRecordFormB, true, false);
}

// The log's running flag held at 1 from power-up: RESULT would read running
// with no run, so the idle check logs cause 21 within the bound, with no
// quiesce or handoff, and keeps it until rst_n

int test_run_record_running_idle(const TestContext& t) {
  RunSpec spec = pass_spec(t.seed);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  if (!expect_model_result(h, spec, kResultPass)) return h.errors();
  Watch watch(h);
  SiteForce running(h, kLogRunning);
  if (!watch.found() || !running.found()) return h.errors();
  watch.watch_output();
  load_image(h, spec);
  mark_power_up_upset(h);
  if (!running.hold_all(true)) return h.errors();
  h.power_on_reset();
  uint64_t deadline = h.cycle() + 256;
  while (result_code(watch.result("with no run")) == uint32_t(kResultRunning) &&
         h.cycle() < deadline) {
  }
  std::printf("both units idle from edge %llu, RESULT 0x%02x after edge %llu\n",
              (unsigned long long)watch.idle_since(), watch.last(),
              (unsigned long long)h.cycle());
  Log log = wait_idle_fault(h, watch, "with no run");
  expect_cause_kept(h, watch, log, kCauseRunRecord, "after LOG_CLEAR");

  std::printf("--- released, rst_n, fault-free run\n");
  running.release();
  pulse_rst_n(h);
  h.clear_upset();
  expect_passing_run(h, watch, spec);
  return h.errors();
}

const bool registered = register_tests({
    {"run_record_logged_stuck", test_run_record_logged_stuck},
    {"run_record_logged_in_run", test_run_record_logged_in_run},
    {"run_record_rail_b_error", test_run_record_rail_b_error},
    {"run_record_rail_b_cause_bits", test_run_record_rail_b_cause_bits},
    {"run_record_ending_reset_pin", test_run_record_ending_reset_pin},
    {"run_record_ending_high_power_up", test_run_record_ending_high_power_up},
    {"run_record_ending_high_mid_run", test_run_record_ending_high_mid_run},
    {"run_record_result_field", test_run_record_result_field},
    {"run_record_tp_change_held", test_run_record_tp_change_held},
    {"run_record_form_a_set", test_run_record_form_a_set},
    {"run_record_form_a_clear", test_run_record_form_a_clear},
    {"run_record_form_b_set", test_run_record_form_b_set},
    {"run_record_form_b_clear", test_run_record_form_b_clear},
    {"run_record_running_idle", test_run_record_running_idle},
});

}  // namespace

}  // namespace uvl
