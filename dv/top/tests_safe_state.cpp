// The self-check's safe state, and the run lock from a sequencer fault to rst_n
#include <cstdio>
#include <string>
#include <vector>

#include "seq_probe.h"
#include "tap.h"
#include "tests.h"

namespace uvl {

namespace {

constexpr uint32_t kStatusFlags = RegisterModel::kStatusFlagMask | kStatusIsolated;
constexpr uint64_t kHoldCycles = 4096;
constexpr int kResetCycles = 16;
constexpr int64_t kFirstSafeRead = 1;
constexpr uint32_t kModeStopOnFail = 1u << 2;
constexpr uint32_t kModeDiagEn = 1u << 1;

// The safe state's outputs at every edge from the rise of rh_req, and the
// first edge after START with the error pair at (1, 0)
class SafeWatch {
 public:
  explicit SafeWatch(Harness& h) : h_(h) {
    h_.cycle_watch = [this] { step(); };
  }
  ~SafeWatch() { h_.cycle_watch = nullptr; }

  void step() {
    bool error = h_.safe_err_p() && !h_.safe_err_n();
    if (error && !error_cycle) error_cycle = h_.cycle();
    if (h_.q_reqn() == 0 && !quiesce_cycle) quiesce_cycle = h_.cycle();
    if (h_.clamp_en() && !clamp_cycle) clamp_cycle = h_.cycle();
    if (!h_.rh_req_rise_count) return;
    if (!cycles) {
      pulse_a_ = h_.last_pulse_a_cycle;
      pulse_b_ = h_.last_pulse_b_cycle;
    }
    ++cycles;
    std::string missing;
    if (!h_.clamp_en()) missing += " clamp_en";
    if (h_.q_reqn() != 0) missing += " q_reqn";
    if (h_.scan_en()) missing += " scan_en";
    if (!h_.rh_req()) missing += " rh_req";
    if (!error) missing += " error_pair";
    if (h_.last_pulse_a_cycle != pulse_a_) missing += " part_clk_a";
    if (h_.last_pulse_b_cycle != pulse_b_) missing += " part_clk_b";
    if (!missing.empty() && !broken++) {
      first_broken = h_.cycle();
      first_missing = missing;
    }
  }

  void stop() { h_.cycle_watch = nullptr; }

  uint64_t error_cycle = 0;
  uint64_t quiesce_cycle = 0;
  uint64_t clamp_cycle = 0;
  uint64_t cycles = 0;
  int broken = 0;
  uint64_t first_broken = 0;
  std::string first_missing;

 private:
  Harness& h_;
  uint64_t pulse_a_ = 0;
  uint64_t pulse_b_ = 0;
};

struct StatusSample {
  uint64_t cycle;  // the access edge, after which the read was taken
  uint32_t status;
};

// The log as the registers show it, for the model
LogImage read_log_image(Harness& h) {
  LogImage log;
  log.result = int(result_code(h.read(kRegResult)));
  log.cause = h.read(kRegCause);
  log.error = (h.read(kRegStatus) & kStatusError) != 0;
  return log;
}

// STATUS flags against the model, ISOLATED compared where the caller knows it
void expect_status(Harness& h, const std::string& what, uint32_t status, const RegisterModel& regs,
                   uint32_t isolated_mask = 0, bool isolated = true) {
  uint32_t mask = RegisterModel::kStatusFlagMask | isolated_mask;
  uint32_t expected = regs.status_flags() | (isolated ? isolated_mask : 0);
  expect_eq(h, ("STATUS flags " + what).c_str(), status & mask, expected);
}

// The log, STATUS and the error pair in the safe state, before and after a
// LOG_CLEAR, which clears only the diagnostic part of the log there. Whether
// a state stuck at idle after START also leaves the sequencer's run report
// high, which is cause 20, depends on where the fault sits, so cause 20 may
// stand beside cause 14.
void expect_safe_log(Harness& h, const RegisterModel& regs, const char* when) {
  Log log = read_log(h);
  std::printf("%s: RESULT 0x%02x CAUSE 0x%06x STATUS 0x%08x\n", when, log.result, log.cause,
              log.status);
  std::string where = std::string(" ") + when;
  expect_eq(h, ("RESULT" + where).c_str(), log.result, kResultBistFault | kResultError);
  expect_eq(h, ("CAUSE" + where).c_str(), log.cause & ~kCauseRunStatus, kCauseCountMismatch);
  expect_status(h, where, log.status, regs, kStatusIsolated);
  expect_error_pair(h, true);
}

// Outputs while rst_n is asserted and at the first edge after it
std::string reset_outputs(Harness& h) {
  std::string missing;
  if (h.clamp_en()) missing += " clamp_en";
  if (h.scan_en()) missing += " scan_en";
  if (h.rh_req()) missing += " rh_req";
  if (h.otp_req()) missing += " otp_req";
  if (h.q_reqn() != (1u << kNumQPorts) - 1) missing += " q_reqn";
  if (h.apb_pready()) missing += " apb_pready";
  if (h.safe_err_p() || !h.safe_err_n()) missing += " error_pair";
  return missing;
}

// The sequencer's state register held at idle, a stuck register
bool hold_seq_idle(Harness& h) {
  h.mark_upset();
  for (int bit = 0; bit < kSeqStateWidth; ++bit)
    if (!h.hold_bit(kSeqState, bit, bit == kSeqIdleBit)) {
      h.error("could not hold the sequencer's state");
      return false;
    }
  return true;
}

// One run of the stuck sequencer. Polling starts offset cycles after START,
// so that two runs read STATUS at every edge between them. Returns the
// access edges of the reads, counted from the rise of rh_req.
std::vector<int64_t> run_stuck_sequencer(Harness& h, RunSpec& spec, int offset) {
  std::vector<int64_t> read_at;
  if (h.signal_width(kSeqState) != kSeqStateWidth) {
    h.error(std::string("test setup: ") + kSeqState + " not found as a 10-bit register");
    return read_at;
  }
  h.strict_timing = false;
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  RegisterModel regs = configured_model(spec, kSideApb, false);

  // The sequencer stays in idle through START and after it, as a stuck
  // state register would
  if (!hold_seq_idle(h)) return read_at;
  SafeWatch watch(h);
  h.begin_run();
  bool started = h.write(kRegCtrl, kCtrlStart);
  expect_eq(h, "START accepted", started, regs.write(kSideApb, kRegCtrl, kCtrlStart));
  if (!started) return read_at;
  const uint64_t start_cycle = h.cycle();
  h.ticks(offset);

  // STATUS back to back, two cycles a read, until the safe state has lasted
  // kHoldCycles
  std::vector<StatusSample> samples;
  while (!h.rh_req_rise_count || h.cycle() < h.rh_req_rise_cycle + kHoldCycles) {
    if (!h.rh_req_rise_count && h.cycle() > start_cycle + 8192) {
      h.error("no rh_req within 8192 cycles of START");
      return read_at;
    }
    ApbResult answer = h.apb(false, kRegStatus, 0);
    if (answer.slverr) h.error("STATUS read refused");
    samples.push_back(StatusSample{h.cycle(), answer.rdata});
  }
  const uint64_t rise = h.rh_req_rise_cycle;
  std::printf("START at cycle %llu, q_reqn low at %llu, clamp_en at %llu, error pair set at %llu, "
              "rh_req at %llu\n",
              (unsigned long long)start_cycle, (unsigned long long)watch.quiesce_cycle,
              (unsigned long long)watch.clamp_cycle, (unsigned long long)watch.error_cycle,
              (unsigned long long)rise);
  if (!watch.error_cycle || watch.error_cycle > rise) {
    h.error("error pair not set when rh_req rose");
  } else {
    // The error is set once the fault is logged, so the detection came no
    // later than that edge
    std::printf("error pair to rh_req: %llu cycles\n",
                (unsigned long long)(rise - watch.error_cycle));
    if (rise - watch.error_cycle > kHandoffBound)
      h.error("error pair to rh_req over 256 cycles");
  }

  // STATUS as it changes. The run lock holds from START to rst_n, through
  // the run's end in the guard's view and the self-check's count, so OWNER
  // and RUN_ACTIVE are the model's in every read. ISOLATED is 1 once the
  // self-check has decided, an edge before rh_req rises. An access may be
  // served in its setup phase, from the values before that edge, so the read
  // whose access edge is the rise of rh_req can still show the values from
  // before the decision, and ISOLATED is required from the next read on.
  // RESULT, and with it START_BLOCKED, has two more cycles.
  uint32_t last = ~0u;
  int wrong = 0;
  const uint32_t lock_mask = kStatusOwnerMask | kStatusRunActive;
  const uint32_t lock_expected = regs.status_flags() & lock_mask;
  for (const StatusSample& sample : samples) {
    const int64_t from_rise = int64_t(sample.cycle) - int64_t(rise);
    read_at.push_back(from_rise);
    if (sample.status != last)
      std::printf("STATUS %s from the read at %lld cycles from rh_req\n",
                  hex(sample.status).c_str(), (long long)from_rise);
    last = sample.status;
    uint32_t expected = lock_expected;
    uint32_t mask = lock_mask;
    if (from_rise >= kFirstSafeRead) {
      expected |= kStatusIsolated;
      mask |= kStatusIsolated;
    }
    if (from_rise >= kFirstSafeRead + 2) {
      expected |= kStatusError | kStatusStartBlocked;
      mask |= kStatusError | kStatusStartBlocked;
    }
    if ((sample.status & mask) != expected && !wrong++)
      h.error("STATUS " + hex(sample.status) + " " + std::to_string(from_rise) +
              " cycles from rh_req, expected " + hex(expected) + " in " + hex(mask));
  }
  if (wrong) h.error(std::to_string(wrong) + " STATUS reads wrong from START to the safe state");

  // The log, then START and LOG_CLEAR, which change nothing that is seen
  regs.set_phase(RunPhase::kSafeState);
  regs.set_log(read_log_image(h));
  expect_safe_log(h, regs, "in the safe state");
  expect_eq(h, "START accepted in the safe state", !h.apb(true, kRegCtrl, kCtrlStart).slverr,
            regs.write(kSideApb, kRegCtrl, kCtrlStart));
  expect_eq(h, "LOG_CLEAR accepted in the safe state",
            !h.apb(true, kRegCtrl, kCtrlLogClear).slverr,
            regs.write(kSideApb, kRegCtrl, kCtrlLogClear));
  h.ticks(256);
  expect_safe_log(h, regs, "after LOG_CLEAR");
  expect_eq(h, "START accepted after LOG_CLEAR", !h.apb(true, kRegCtrl, kCtrlStart).slverr,
            regs.write(kSideApb, kRegCtrl, kCtrlStart));

  // The run counts as active for requests until rst_n, so a configuration
  // write and RELEASE are refused and the block stays APB's
  const uint32_t mode = mode_register(spec.cfg) ^ kModeStopOnFail;
  expect_eq(h, "MODE write accepted in the safe state", h.write(kRegMode, mode),
            regs.write(kSideApb, kRegMode, mode));
  expect_eq(h, "RELEASE accepted in the safe state", h.write(kRegCtrl, kCtrlRelease),
            regs.write(kSideApb, kRegCtrl, kCtrlRelease));
  expect_eq(h, "MODE in the safe state", h.read(kRegMode), regs.config(kRegMode));
  uint32_t status = h.read(kRegStatus);
  std::printf("after the MODE write and RELEASE: STATUS 0x%08x\n", status);
  expect_status(h, "after RELEASE", status, regs, kStatusIsolated);
  h.ticks(64);

  watch.stop();
  std::printf("safe state held %llu cycles\n", (unsigned long long)watch.cycles);
  if (watch.broken)
    h.error("safe state left in " + std::to_string(watch.broken) + " cycles, first at cycle " +
            std::to_string(watch.first_broken) + " (" + watch.first_missing + " )");

  // rst_n with the partition reset beside it. The stuck register stays, and
  // its value is the reset state.
  h.set_rst_n(false);
  std::string missing = reset_outputs(h);
  for (int n = 0; n < kResetCycles && missing.empty(); ++n) {
    h.tick();
    missing = reset_outputs(h);
  }
  h.set_rst_n(true);
  h.tick();
  regs.reset();
  if (missing.empty()) missing = reset_outputs(h);
  if (!missing.empty()) h.error("not at the reset values during rst_n:" + missing);
  if (h.resetctl.ack || h.resetctl.partition_reset)
    h.error("the reset controller still holds the partition reset after rst_n");
  h.ticks(8);
  for (int round = 0; round < 2; ++round) {
    Log log = read_log(h);
    std::printf("after rst_n: RESULT 0x%02x CAUSE 0x%06x STATUS 0x%08x\n", log.result, log.cause,
                log.status);
    expect_eq(h, "RESULT after rst_n", log.result, 0);
    expect_eq(h, "CAUSE after rst_n", log.cause, 0);
    expect_eq(h, "STATUS after rst_n", log.status, 0);
    expect_error_pair(h, false);
    expect_idle_outputs(h);
    h.ticks(512);
  }

  // Without the fault the same run passes
  h.release_bits();
  std::printf("--- the same run without the fault\n");
  run_and_check(h, spec, false);
  return read_at;
}

// A START accepted while the sequencer's state register is stuck at idle.
// The guard finds the run missing and takes the safe state by itself.
// STATUS.RUN_ACTIVE must read 1 from START to rst_n, and STATUS.ISOLATED
// from the edge before rh_req rises. Two runs read STATUS on alternate
// edges, so the first read that must show ISOLATED is made.
int test_safe_state_status(const TestContext& t) {
  int errors = 0;
  bool first_read = false;
  for (int offset = 0; offset < 2; ++offset) {
    std::printf("--- reads from %d cycles after START\n", offset);
    std::mt19937_64 rng(t.seed);
    RunSpec spec = basic_spec(16, 2, 4, t.seed);
    make_records(spec, rng);
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    for (int64_t at : run_stuck_sequencer(h, spec, offset)) {
      first_read = first_read || at == kFirstSafeRead;
    }
    errors += h.errors();
  }
  if (!first_read) {
    std::printf("ERROR: test setup: no STATUS read at the edge after the rise of rh_req\n");
    ++errors;
  }
  return errors;
}

// Run lock through the fault window

// A request of the window, with a value that differs from the configuration
struct LockRequest {
  const char* name;
  uint32_t addr;
  uint32_t value;
};

constexpr uint16_t kTpWordBefore = 0x5A5A;

std::vector<LockRequest> window_requests(const RunSpec& spec, int round) {
  const uint32_t mode = mode_register(spec.cfg) ^ (round ? kModeDiagEn : kModeStopOnFail);
  const uint32_t tp_word = round ? 0x0FF0u : 0xA5A5u;
  return {{"MODE write", kRegMode, mode},
          {"TP_ENABLE write", kRegTpEnable, tp_word},
          {"START", kRegCtrl, kCtrlStart},
          {"RELEASE", kRegCtrl, kCtrlRelease},
          {"ABORT", kRegCtrl, kCtrlAbort},
          {"LOG_CLEAR", kRegCtrl, kCtrlLogClear},
          {"START after LOG_CLEAR", kRegCtrl, kCtrlStart}};
}

// What the window's requests leave: the configuration as the model has it,
// STATUS, and the log, of which LOG_CLEAR clears only the diagnostic part
// and ABORT nothing. The decision can add causes, so CAUSE is checked to
// keep every cause it had.
void expect_after_requests(Harness& h, const RegisterModel& regs, const LogImage& before,
                           const std::string& when, uint32_t isolated_mask) {
  for (uint32_t addr : {uint32_t(kRegMode), uint32_t(kRegTpEnable)})
    expect_eq(h, ("configuration " + hex(addr) + " " + when).c_str(), h.read(addr),
              regs.config(addr));
  uint32_t result = h.read(kRegResult), cause = h.read(kRegCause);
  expect_status(h, when, h.read(kRegStatus), regs, isolated_mask);
  expect_eq(h, ("RESULT " + when).c_str(), result_code(result), uint32_t(regs.log().result));
  expect_eq(h, ("RESULT.ERROR " + when).c_str(), result_error(result), regs.log().error);
  expect_eq(h, ("causes kept " + when).c_str(), cause & before.cause, regs.log().cause);
  expect_eq(h, ("abort causes " + when).c_str(), cause & kAbortCauses, before.cause & kAbortCauses);
}

// Sequencer stuck in idle in a run that APB owns, with the window's
// requests over APB: first between the run's end in the guard's view (RESULT
// leaves running) and the self-check's decision, then in the safe state,
// then after rst_n. Every answer and every register value comes from the
// model's run lock.
int test_run_lock_window_apb(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int length = 16, patterns = 4;
  RunSpec spec = basic_spec(length, 2, patterns, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  if (h.signal_width(kSeqState) != kSeqStateWidth) {
    h.error(std::string("test setup: ") + kSeqState + " not found");
    return h.errors();
  }
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  RegisterModel regs = configured_model(spec, kSideApb, false);
  expect_eq(h, "TP_ENABLE write accepted", h.write(kRegTpEnable, kTpWordBefore),
            regs.write(kSideApb, kRegTpEnable, kTpWordBefore));
  h.begin_run();
  expect_eq(h, "START accepted", h.write(kRegCtrl, kCtrlStart),
            regs.write(kSideApb, kRegCtrl, kCtrlStart));
  if (!h.wait_for([&] { return h.shifts_this_run >= uint64_t(length + length / 2); }, 20000,
                  "second window"))
    return h.errors();
  expect_status(h, "in the run", h.read(kRegStatus), regs, kStatusIsolated);

  // The upset, then RESULT until the run has ended in the guard's view
  if (!hold_seq_idle(h)) return h.errors();
  const uint64_t upset = h.cycle();
  uint64_t ended = 0;
  while (!ended && !h.rh_req_rise_count && h.cycle() < upset + 512) {
    uint64_t setup = h.cycle();
    // The error can be set before RESULT leaves running
    const uint32_t mask = kStatusOwnerMask | kStatusRunActive | kStatusStartBlocked;
    expect_eq(h, "STATUS flags before the run end", h.read(kRegStatus) & mask,
              regs.status_flags() & mask);
    if (result_code(h.read(kRegResult)) != kResultRunning) ended = setup;
  }
  if (!ended || h.rh_req_rise_count) {
    h.error("test setup: RESULT still running at rh_req or 512 cycles after the upset");
    return h.errors();
  }

  // While the self-check counts
  regs.set_phase(RunPhase::kSelfCheck);
  LogImage before = read_log_image(h);
  regs.set_log(before);
  const uint64_t first_setup = h.cycle();
  for (const LockRequest& request : window_requests(spec, 0)) {
    ApbResult answer = h.apb(true, request.addr, request.value);
    expect_eq(h, (std::string(request.name) + " accepted before the decision").c_str(),
              !answer.slverr, regs.write(kSideApb, request.addr, request.value));
    expect_eq(h, (std::string(request.name) + " read data").c_str(), answer.rdata, 0);
  }
  const uint64_t last_setup = h.cycle();
  expect_after_requests(h, regs, before, "before the decision", 0);
  const uint64_t checks_done = h.cycle();

  if (!h.wait_for([&] { return h.rh_req_rise_count > 0; }, 4096, "rh_req after the upset"))
    return h.errors();
  const uint64_t decision = h.rh_req_rise_cycle - 1;
  std::printf("upset after edge %llu, run end seen from %llu, requests from %llu to %llu, checks "
              "to %llu, decision at %llu\n",
              (unsigned long long)upset, (unsigned long long)ended,
              (unsigned long long)first_setup, (unsigned long long)last_setup,
              (unsigned long long)checks_done, (unsigned long long)decision);
  if (checks_done + 1 >= decision)
    h.error("test setup: the requests and their checks did not end before the decision");
  if (h.rh_req_rise_cycle - upset > kHandoffBound)
    h.error("sequencer fault to rh_req over 256 cycles");

  // In the safe state
  h.ticks(64);
  if (!h.rh_req() || !h.clamp_en()) h.error("test setup: no safe state after the decision");
  regs.set_phase(RunPhase::kSafeState);
  before = read_log_image(h);
  regs.set_log(before);
  for (const LockRequest& request : window_requests(spec, 1)) {
    ApbResult answer = h.apb(true, request.addr, request.value);
    expect_eq(h, (std::string(request.name) + " accepted in the safe state").c_str(),
              !answer.slverr, regs.write(kSideApb, request.addr, request.value));
  }
  expect_after_requests(h, regs, before, "in the safe state", kStatusIsolated);

  // rst_n ends the lock and returns the configuration to its reset values
  h.set_rst_n(false);
  h.ticks(kResetCycles);
  h.set_rst_n(true);
  h.ticks(4);
  regs.reset();
  expect_status(h, "after rst_n", h.read(kRegStatus), regs, kStatusIsolated, false);
  expect_eq(h, "TP_ENABLE after rst_n", h.read(kRegTpEnable), regs.config(kRegTpEnable));
  expect_eq(h, "TP_ENABLE write accepted after rst_n", h.write(kRegTpEnable, kTpWordBefore),
            regs.write(kSideApb, kRegTpEnable, kTpWordBefore));
  expect_eq(h, "TP_ENABLE read after its write", h.read(kRegTpEnable),
            regs.config(kRegTpEnable));
  h.release_bits();
  return h.errors();
}

// TAP scans of the window. The REG_ACCESS scan of a request is shifted in
// during the run and parked in Pause-DR, then sent through Update-DR once
// RESULT has shown the run's end, because a whole scan takes longer than the
// self-check's 128-cycle count.
void park_scan(Jtag& jtag, uint64_t command) {
  jtag.select_reg_access();
  jtag.clock(true, false);
  jtag.clock(false, false);
  jtag.clock(false, false);
  for (int n = 0; n < kRegAccessLength; ++n)
    jtag.clock(n == kRegAccessLength - 1, (command >> n) & 1);
  jtag.clock(false, false);
  jtag.run();
  if (jtag.state() != TapState::kPauseDr) jtag.harness().error("test setup: scan not in Pause-DR");
}

void update_parked_scan(Jtag& jtag) {
  jtag.clock(true, false);
  jtag.clock(true, false);
  jtag.clock(false, false);
  jtag.run();
}

// The answer of the last access, taken by the Capture-DR of a harmless scan
TapCapture take_answer(Jtag& jtag) {
  jtag.idle(2);
  TapCapture answer = jtag.scan_command(kNoopCommand);
  if (answer.busy) jtag.harness().error("the parked access still BUSY");
  return answer;
}

// Cycles from Update-DR until the clk side has served the access: the
// falling tck edge of Update-DR, the request's synchronizer and the serve
constexpr uint64_t kTapServeCycles = 16;

// The same requests over the TAP, which owns the block and runs it. One
// request lands between the run's end and the decision in each run. With
// in_safe_state every request of the window follows in the safe state, and
// rst_n after them.
int run_lock_window_tap(const TestContext& t, size_t index, uint64_t seed, bool in_safe_state) {
  std::mt19937_64 rng(seed);
  const int length = 16, patterns = 8;
  RunSpec spec = basic_spec(length, 2, patterns, seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, seed, faulty(spec));
  h.strict_timing = false;
  if (h.signal_width(kSeqState) != kSeqStateWidth) {
    h.error(std::string("test setup: ") + kSeqState + " not found");
    return h.errors();
  }
  load_image(h, spec);
  Jtag jtag(h);
  h.power_on_reset();
  jtag.idle(1);
  // The TAP takes ownership with its first write, which returns every
  // register to its reset value, so the writes of reset values are left out
  RegisterModel regs;
  for (const auto& [addr, value] : config_writes(spec))
    if (value != RegisterModel::reset_value(addr))
      expect_eq(h, ("TAP write of " + hex(addr) + " accepted").c_str(), jtag.write(addr, value),
                regs.write(kSideTap, addr, value));
  for (const auto& [addr, value] : config_writes(spec))
    expect_eq(h, ("test setup: model configuration " + hex(addr)).c_str(), regs.config(addr),
              value);
  expect_eq(h, "TAP TP_ENABLE write accepted", jtag.write(kRegTpEnable, kTpWordBefore),
            regs.write(kSideTap, kRegTpEnable, kTpWordBefore));
  h.begin_run();
  expect_eq(h, "TAP START accepted", jtag.write(kRegCtrl, kCtrlStart),
            regs.write(kSideTap, kRegCtrl, kCtrlStart));

  // The request's scan waits in Pause-DR while the run shifts
  const LockRequest request = window_requests(spec, 0)[index];
  std::printf("--- %s over the TAP\n", request.name);
  park_scan(jtag, reg_access_command(true, request.addr, request.value));
  const uint64_t run_shifts = uint64_t(2 * patterns * length);
  if (h.shifts_this_run == 0 || h.shifts_this_run + length >= run_shifts || h.rh_req_rise_count) {
    h.error("test setup: the scan was not parked within the run's windows (" +
            std::to_string(h.shifts_this_run) + " shifts)");
    return h.errors();
  }
  expect_status(h, "in the TAP's run", h.read(kRegStatus), regs, kStatusIsolated);

  if (!hold_seq_idle(h)) return h.errors();
  const uint64_t upset = h.cycle();
  uint64_t ended = 0;
  while (!ended && !h.rh_req_rise_count && h.cycle() < upset + 512) {
    uint64_t setup = h.cycle();
    if (result_code(h.read(kRegResult)) != kResultRunning) ended = setup;
  }
  if (!ended || h.rh_req_rise_count) {
    h.error("test setup: RESULT still running at rh_req or 512 cycles after the upset");
    return h.errors();
  }
  regs.set_phase(RunPhase::kSelfCheck);
  LogImage before = read_log_image(h);
  regs.set_log(before);
  update_parked_scan(jtag);
  const uint64_t update = jtag.update_dr_edges.empty() ? 0 : jtag.update_dr_edges.back();
  const bool expected = regs.write(kSideTap, request.addr, request.value);
  expect_status(h, "after the TAP's Update-DR", h.read(kRegStatus), regs);
  const uint64_t status_read = h.cycle();
  TapCapture answer = take_answer(jtag);
  expect_eq(h, (std::string(request.name) + " accepted before the decision").c_str(),
            !answer.error, expected);
  expect_eq(h, (std::string(request.name) + " RDATA").c_str(), answer.rdata, 0);

  if (!h.wait_for([&] { return h.rh_req_rise_count > 0; }, 4096, "rh_req after the upset"))
    return h.errors();
  const uint64_t decision = h.rh_req_rise_cycle - 1;
  std::printf("upset after edge %llu, run end seen from %llu, Update-DR at %llu, decision at "
              "%llu\n",
              (unsigned long long)upset, (unsigned long long)ended, (unsigned long long)update,
              (unsigned long long)decision);
  if (!update || update <= ended || update + kTapServeCycles >= decision ||
      status_read + 1 >= decision)
    h.error("test setup: the TAP access or the STATUS read after it not between the run end "
            "and the decision");

  // The log and configuration the request left, read in the safe state. The
  // decision adds cause 14, so the log is compared with what the request
  // left before it.
  h.ticks(64);
  if (!h.rh_req() || !h.clamp_en()) h.error("test setup: no safe state after the decision");
  expect_eq(h, "TAP read of MODE", jtag.read(kRegMode), regs.config(kRegMode));
  expect_eq(h, "TAP read of TP_ENABLE", jtag.read(kRegTpEnable), regs.config(kRegTpEnable));
  uint32_t result = h.read(kRegResult), cause = h.read(kRegCause);
  expect_eq(h, "RESULT after the request", result_code(result), uint32_t(regs.log().result));
  expect_eq(h, "causes kept after the request", cause & before.cause, regs.log().cause);

  if (!in_safe_state) {
    h.release_bits();
    return h.errors();
  }

  // Every request of the window over the TAP in the safe state
  regs.set_phase(RunPhase::kSafeState);
  before = read_log_image(h);
  regs.set_log(before);
  for (const LockRequest& late : window_requests(spec, 1))
    expect_eq(h, (std::string("TAP ") + late.name + " accepted in the safe state").c_str(),
              !jtag.access(true, late.addr, late.value).error,
              regs.write(kSideTap, late.addr, late.value));
  expect_after_requests(h, regs, before, "in the safe state", kStatusIsolated);

  // rst_n ends the lock, and the TAP configures again
  h.set_rst_n(false);
  h.ticks(kResetCycles);
  h.set_rst_n(true);
  h.ticks(4);
  regs.reset();
  expect_eq(h, "TAP TP_ENABLE write accepted after rst_n", jtag.write(kRegTpEnable, kTpWordBefore),
            regs.write(kSideTap, kRegTpEnable, kTpWordBefore));
  expect_status(h, "after rst_n", h.read(kRegStatus), regs, kStatusIsolated, false);
  expect_eq(h, "TP_ENABLE after rst_n", jtag.read(kRegTpEnable), regs.config(kRegTpEnable));
  h.release_bits();
  return h.errors();
}

// MODE write, TP_ENABLE write, START and LOG_CLEAR, each in its own run
int test_run_lock_window_tap(const TestContext& t) {
  int errors = 0;
  const std::vector<LockRequest> requests = window_requests(RunSpec{}, 0);
  for (size_t index = 0; index < requests.size(); ++index) {
    const std::string name = requests[index].name;
    if (name == "MODE write" || name == "TP_ENABLE write" || name == "START" ||
        name == "LOG_CLEAR")
      errors += run_lock_window_tap(t, index, t.seed + index, index == 0);
  }
  return errors;
}

// TP_ENABLE writes back to back from START, with the sequencer's state
// stuck at idle from before START, until the safe state has held for 64
// cycles. The run lock holds in every cycle of that span, from the run
// itself through the run's end in the guard's view and the self-check's
// count to the safe state, so every write is refused. Each write has its own
// value, so an accepted one shows in TP_ENABLE. Two runs start the writes on
// alternate edges, which are marked in edges_reached, counted from START.
int run_writes_from_start(const TestContext& t, int offset, uint64_t& edges_reached) {
  std::vector<int64_t> accepted_at;
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(16, 2, 4, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  if (h.signal_width(kSeqState) != kSeqStateWidth) {
    h.error(std::string("test setup: ") + kSeqState + " not found");
    return h.errors();
  }
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  RegisterModel regs = configured_model(spec, kSideApb, false);
  expect_eq(h, "TP_ENABLE write accepted", h.write(kRegTpEnable, kTpWordBefore),
            regs.write(kSideApb, kRegTpEnable, kTpWordBefore));
  if (!hold_seq_idle(h)) return h.errors();
  h.begin_run();
  expect_eq(h, "START accepted", h.write(kRegCtrl, kCtrlStart),
            regs.write(kSideApb, kRegCtrl, kCtrlStart));
  const uint64_t start_edge = h.cycle();
  h.ticks(offset);

  uint32_t word = 1;
  while (!h.rh_req_rise_count || h.cycle() < h.rh_req_rise_cycle + 64) {
    if (h.cycle() > start_edge + 8192) {
      h.error("no rh_req within 8192 cycles of START");
      return h.errors();
    }
    if (h.rh_req_rise_count) regs.set_phase(RunPhase::kSafeState);
    const bool expected = regs.write(kSideApb, kRegTpEnable, word);
    ApbResult answer = h.apb(true, kRegTpEnable, word);
    const int64_t edge = int64_t(h.cycle()) - int64_t(start_edge);
    edges_reached |= edge < 64 ? uint64_t(1) << edge : 0;
    if (!answer.slverr != expected) accepted_at.push_back(edge);
    ++word;
  }
  std::printf("writes from %d cycles after START, rh_req %llu cycles after START\n", offset,
              (unsigned long long)(h.rh_req_rise_cycle - start_edge));
  if (!accepted_at.empty()) {
    std::string edges;
    for (int64_t edge : accepted_at) edges += " " + std::to_string(edge);
    h.error(std::to_string(accepted_at.size()) +
            " TP_ENABLE writes answered against the model, access edges after START:" + edges);
  }
  expect_eq(h, "TP_ENABLE after the writes", h.read(kRegTpEnable), regs.config(kRegTpEnable));
  h.release_bits();
  return h.errors();
}

int test_run_lock_from_start(const TestContext& t) {
  int errors = 0;
  uint64_t edges_reached = 0;
  for (int offset = 0; offset < 2; ++offset) {
    std::printf("--- writes from %d cycles after START\n", offset);
    errors += run_writes_from_start(t, offset, edges_reached);
  }
  if (edges_reached != ~uint64_t(0) << 2) {
    std::printf("ERROR: test setup: writes did not reach every edge from 2 to 63 after START\n");
    ++errors;
  }
  return errors;
}

const bool registered = register_tests({
    {"safe_state_status", test_safe_state_status},
    {"run_lock_window_apb", test_run_lock_window_apb},
    {"run_lock_window_tap", test_run_lock_window_tap},
    {"run_lock_from_start", test_run_lock_from_start},
});

}  // namespace

}  // namespace uvl
