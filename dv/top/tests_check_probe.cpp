// Parity, capture-train and low-toggle checks: what a fault leaves behind, late faults and reuse
#include <algorithm>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "Vuvl_top.h"
#include "tap.h"
#include "tests.h"

namespace uvl {

namespace {

constexpr uint32_t kCheckCauses = kCauseMisrParity | kCauseCountMismatch | kCauseConfigCopy;
constexpr uint32_t kStatusRunActive = 1u << 2;
constexpr uint32_t kStatusError = 1u << 16;
constexpr uint32_t kStatusStartBlocked = 1u << 17;
constexpr int kBound = 256;

const char kWordPath[] = "top.uvl_top.u_compact.compact_space_s1_q";
const char kTesterPath[] = "top.uvl_top.u_compact.compact_tester_s2_q";
const char kTesterSoPath[] = "top.uvl_top.u_compact.tester_so_q";
const char kSelectionPath[] = "top.uvl_top.u_seq.u_toggle.selection_q";
const char kCapturePath[] = "top.uvl_top.u_seq.u_capture.capture_cfg_q";

// Bits of the packed capture setting, laid out as the CAPTURE register
const int kCaptureBits = 8;
const int kBFirstBit = 4;
const int kStaggerLowBit = 5;

uint32_t capture_bits(const CaptureCfg& cap) {
  return uint32_t(cap.pulses_a - 1) | uint32_t(cap.pulses_b - 1) << 2 | uint32_t(cap.b_first) << 4 |
         uint32_t(cap.stagger) << 5;
}

CaptureCfg capture_of(uint32_t bits) {
  return CaptureCfg{int(bits & 3) + 1, int(bits >> 2 & 3) + 1, bool(bits >> 4 & 1),
                    int(bits >> 5 & 7)};
}

std::string capture_text(const CaptureCfg& cap) {
  char text[64];
  std::snprintf(text, sizeof text, "A %d B %d b_first %d stagger %d", cap.pulses_a, cap.pulses_b,
                int(cap.b_first), cap.stagger);
  return text;
}

bool same_train(const std::vector<CapturePulse>& seen, const std::vector<CapturePulse>& expected) {
  if (seen.size() != expected.size()) return false;
  for (size_t n = 0; n < seen.size(); ++n)
    if (seen[n].offset != expected[n].offset || seen[n].pulse_a != expected[n].pulse_a ||
        seen[n].pulse_b != expected[n].pulse_b)
      return false;
  return true;
}

std::string train_text(const std::vector<CapturePulse>& pulses) {
  std::string text;
  for (const CapturePulse& pulse : pulses)
    text += " " + std::to_string(pulse.offset) + (pulse.pulse_a ? "A" : "") +
            (pulse.pulse_b ? "B" : "");
  return text.empty() ? " none" : text;
}

// Reports a train that is not the expected one
bool expect_train(Harness& h, const std::vector<CapturePulse>& seen, const CaptureCfg& cap,
                  const std::string& what) {
  auto expected = capture_schedule(cap, kScanEnK);
  if (same_train(seen, expected)) return true;
  h.error(what + " is" + train_text(seen) + ", expected" + train_text(expected) + " of " +
          capture_text(cap));
  return false;
}

// The stuck setting must have changed the first train of the run, or the
// probe shows nothing
void expect_changed_train(Harness& h, const CaptureCfg& committed, const std::string& what) {
  if (h.windows.empty()) {
    h.error(what + ": no train before the exit");
    return;
  }
  auto expected = capture_schedule(committed, kScanEnK);
  std::printf("%s is%s, the committed setting's%s\n", what.c_str(),
              train_text(h.windows[0].pulses).c_str(), train_text(expected).c_str());
  if (same_train(h.windows[0].pulses, expected))
    h.error(what + " is the committed setting's, so the stuck setting changed nothing");
}

// Offset of the first edge at which two trains differ
int first_difference(const std::vector<CapturePulse>& seen,
                     const std::vector<CapturePulse>& expected) {
  size_t n = 0;
  while (n < seen.size() && n < expected.size() && seen[n].offset == expected[n].offset &&
         seen[n].pulse_a == expected[n].pulse_a && seen[n].pulse_b == expected[n].pulse_b)
    ++n;
  if (n < seen.size() && n < expected.size()) return std::min(seen[n].offset, expected[n].offset);
  if (n < seen.size()) return seen[n].offset;
  if (n < expected.size()) return expected[n].offset;
  return -1;
}

RunSpec probe_spec(std::mt19937_64& rng, uint64_t seed, int length, int patterns,
                   const std::vector<CaptureCfg>& caps, const std::vector<int>& shares) {
  const int intervals = int(caps.size());
  RunSpec spec = basic_spec(length, intervals, patterns, seed);
  spec.records.resize(size_t(intervals));
  for (int i = 0; i < intervals; ++i) {
    spec.records[size_t(i)].index = i;
    spec.records[size_t(i)].seed = rng() | 1;
    spec.records[size_t(i)].cap = caps[size_t(i)];
    spec.records[size_t(i)].low_toggle = shares[size_t(i)];
  }
  make_records(spec, rng, false);
  return spec;
}

// The compare latency is the block's own, so a retry may start after or
// before the boundary window's capture, and either prediction is accepted
RunPrediction predict_timing(const RunSpec& spec, bool after) {
  RunConfig cfg = spec.cfg;
  cfg.retry_after_boundary_capture = after;
  return predict(cfg, spec.records, faulty(spec));
}

bool log_is(const Log& log, const RunPrediction& p) {
  return result_code(log.result) == uint32_t(p.result) && log.cause == p.cause &&
         log.class_lo == p.class_lo && log.class_hi == p.class_hi &&
         log.retries == p.retries_reg && log.sig_lo == uint32_t(p.last_signature) &&
         log.sig_hi == uint32_t(p.last_signature >> 32);
}

RunPrediction expect_model(Harness& h, const Log& log, const RunSpec& spec) {
  RunPrediction after = predict_timing(spec, true), before = predict_timing(spec, false);
  if (log.cause & kCheckCauses) {
    char text[100];
    std::snprintf(text, sizeof text, "legal run logged CAUSE 0x%05x", log.cause);
    h.error(text);
  }
  if (!log_is(log, after) && log_is(log, before)) {
    expect_prediction(h, log, before);
    return before;
  }
  expect_prediction(h, log, after);
  return after;
}

// Stuck-at fault on a chain that no record masks, for which the model
// predicts the given result with either retry timing
bool pick_fault(RunSpec& spec, std::mt19937_64& rng, int first_capture, int last_capture,
                int result) {
  for (int attempt = 0; attempt < 400; ++attempt) {
    Fault fault{Fault::Kind(rng() % 2), int(rng() % kNumChains),
                int(rng() % uint64_t(spec.cfg.shift_len)), first_capture, last_capture};
    bool masked = false;
    for (auto& record : spec.records) masked = masked || bit_of(record.mask, fault.chain);
    if (masked) continue;
    spec.faults = {fault};
    if (predict_timing(spec, true).result == result &&
        predict_timing(spec, false).result == result)
      return true;
  }
  spec.faults.clear();
  return false;
}

bool read_value(Harness& h, const char* path, uint32_t& value) {
  std::vector<uint32_t> words;
  if (!h.read_signal(path, words) || words.empty()) return false;
  value = words[0];
  return true;
}

// Holds the bits of mask at their value in value, a stuck register field
bool hold_field(Harness& h, const char* path, uint32_t value, uint32_t mask) {
  bool done = true;
  for (int bit = 0; bit < 32; ++bit)
    if (mask >> bit & 1) done = h.hold_bit(path, bit, value >> bit & 1) && done;
  return done;
}

bool needs(Harness& h, const char* path) {
  if (h.signal_exists(path)) return true;
  h.error(std::string(path) + " not found in the design");
  return false;
}

// Cycles from the detection to the rise of rh_req, against the
// specification's 256
long long expect_bound(Harness& h, uint64_t detection, const char* what) {
  if (!h.rh_req_rise_count) {
    h.error(std::string("no rh_req after ") + what);
    return -1;
  }
  long long cycles = (long long)h.rh_req_rise_cycle - (long long)detection;
  std::printf("%s at cycle %llu, rh_req at %llu: %lld cycles\n", what,
              (unsigned long long)detection, (unsigned long long)h.rh_req_rise_cycle, cycles);
  metric("bist_fault_to_rh_req_cycles", cycles);
  if (cycles < 0) h.error(std::string("rh_req rose before ") + what);
  if (cycles > kBound) h.error(std::string(what) + " to rh_req over 256 cycles");
  return cycles;
}

// Counts the shift edges that load chain_si equal to target, and the cycle of
// the last one
struct ShiftWatch {
  Bits512 target{};
  int seen = 0;
  uint64_t cycle = 0;
  uint64_t last_count = 0;
  void step(Harness& h) {
    if (h.shifts_this_run == last_count) return;
    last_count = h.shifts_this_run;
    if (!h.shift_windows.empty() && !h.shift_windows.back().inputs.empty() &&
        h.shift_windows.back().inputs.back() == target) {
      ++seen;
      cycle = h.shift_windows.back().last_shift_cycle;
    }
  }
};

// Runs until the n-th shift that loads pattern 0 of the interval seeded with
// seed, which is shift 0 of that pattern's window
bool wait_pattern_zero(Harness& h, uint64_t seed, int occurrence, uint64_t& cycle) {
  ShiftWatch watch;
  watch.target = phase_shift(seed);
  bool found = h.wait_for(
      [&] {
        watch.step(h);
        return watch.seen >= occurrence;
      },
      200000, "the window that loads pattern 0 again");
  cycle = watch.cycle;
  return found;
}

// After a check fault

// The error pair in every cycle of a few APB accesses, with the partition
// left alone
struct PairTrace {
  int cycles = 0;
  int clear_cycles = 0;
  int last_clear = -1;
  int broken = 0;
  int touched = 0;
  void step(Harness& h) {
    if (h.safe_err_p() == h.safe_err_n()) ++broken;
    if (!h.safe_err_p() && h.safe_err_n()) {
      ++clear_cycles;
      last_clear = cycles;
    }
    if (h.q_reqn() != (1u << kNumQPorts) - 1 || h.clamp_en() || h.scan_en() || h.rh_req())
      ++touched;
    ++cycles;
  }
};

ApbResult traced_access(Harness& h, bool write, uint32_t addr, uint32_t data, PairTrace& trace) {
  h.start_apb(write, addr, data);
  for (int limit = 0; !h.apb_done() && limit < 70; ++limit) {
    h.tick();
    trace.step(h);
  }
  return h.apb_last();
}

ApbResult traced_write(Harness& h, uint32_t addr, uint32_t data, PairTrace& trace) {
  return traced_access(h, true, addr, data, trace);
}

// The error pair at every clk edge, from the first edge that shows the
// fault's error until the watch ends. A check that keeps its cause keeps the
// error, so any edge without (1, 0) after that is an error.
class ErrorWatch {
 public:
  explicit ErrorWatch(Harness& h) : h_(h) {
    h_.cycle_watch = [this] { step(); };
  }
  ~ErrorWatch() { h_.cycle_watch = nullptr; }
  void step() {
    bool error = h_.safe_err_p() && !h_.safe_err_n();
    if (error && !set_) set_cycle_ = h_.cycle();
    set_ = set_ || error;
    if (set_ && !error && !dips_++) first_dip_ = h_.cycle();
  }
  void finish(const char* until) {
    h_.cycle_watch = nullptr;
    if (!set_) {
      h_.error(std::string("error pair never set before ") + until);
      return;
    }
    std::printf("error pair set from cycle %llu to %s, %d cycles without (1, 0)\n",
                (unsigned long long)set_cycle_, until, dips_);
    if (dips_)
      h_.error("error pair left (1, 0) in " + std::to_string(dips_) +
               " cycles before " + until + ", first in cycle " + std::to_string(first_dip_));
  }

 private:
  Harness& h_;
  bool set_ = false;
  int dips_ = 0;
  uint64_t set_cycle_ = 0;
  uint64_t first_dip_ = 0;
};

// The log after LOG_CLEAR holds the sticky cause again, with nothing else
void expect_logged_again(Harness& h, uint32_t cause, const char* when) {
  Log log = read_log(h);
  std::printf("%s: RESULT 0x%02x CAUSE 0x%05x STATUS 0x%08x\n", when, log.result, log.cause,
              log.status);
  std::string where = std::string(" ") + when;
  expect_eq(h, ("RESULT" + where).c_str(), result_code(log.result), kResultBistFault);
  expect_eq(h, ("RESULT.ERROR" + where).c_str(), log.result >> 4 & 1, 1);
  expect_eq(h, ("CAUSE" + where).c_str(), log.cause, cause);
  expect_eq(h, ("CLASS_LO" + where).c_str(), log.class_lo, 0);
  expect_eq(h, ("CLASS_HI" + where).c_str(), log.class_hi, 0);
  expect_eq(h, ("RETRIES" + where).c_str(), log.retries, 0);
  expect_eq(h, ("SIG_LO" + where).c_str(), log.sig_lo, 0);
  expect_eq(h, ("SIG_HI" + where).c_str(), log.sig_hi, 0);
  expect_eq(h, ("STATUS.ERROR" + where).c_str(), log.status & kStatusError, kStatusError);
  expect_eq(h, ("STATUS.START_BLOCKED" + where).c_str(), log.status & kStatusStartBlocked,
            kStatusStartBlocked);
  expect_eq(h, ("STATUS.RUN_ACTIVE" + where).c_str(), log.status & kStatusRunActive, 0);
  expect_error_pair(h, true);
}

// Rounds of LOG_CLEAR, and the cycles after it that STARTs and STATUS reads
// must reach
constexpr int kClearRounds = 8;
constexpr int kClearWindow = 16;

// A run has ended with the sticky cause. START is refused, and each
// LOG_CLEAR logs the cause again without a cycle of the error pair at
// (0, 1), leaves STATUS.ERROR set and START refused, and leaves the
// partition alone. One APB access takes two cycles, so after each LOG_CLEAR
// we alternate START and STATUS reads back to back, and each round starts
// them one cycle later or in the other order. Over the rounds every cycle
// from the second after the clear to kClearWindow cycles after that is
// reached by both.
void expect_sticky(Harness& h, uint32_t cause) {
  if (!h.apb(true, kRegCtrl, kCtrlStart).slverr) h.error("START accepted after the fault");
  std::vector<bool> start_at(kClearWindow + 8), status_at(kClearWindow + 8);
  for (int round = 0; round < kClearRounds; ++round) {
    PairTrace trace;
    ApbResult before = traced_access(h, false, kRegStatus, 0, trace);
    expect_eq(h, "STATUS.ERROR before LOG_CLEAR", before.rdata & kStatusError, kStatusError);
    if (traced_write(h, kRegCtrl, kCtrlLogClear, trace).slverr)
      h.error("LOG_CLEAR refused after the run");
    const uint64_t clear_cycle = h.cycle();
    for (int n = 0; n < round / 2; ++n) {
      h.tick();
      trace.step(h);
    }
    bool start_next = round % 2 == 0;
    while (h.cycle() < clear_cycle + kClearWindow + 4) {
      ApbResult answer = start_next ? traced_write(h, kRegCtrl, kCtrlStart, trace)
                                    : traced_access(h, false, kRegStatus, 0, trace);
      const int offset = int(h.cycle() - clear_cycle);
      const std::string when = " " + std::to_string(offset) + " cycles after LOG_CLEAR";
      if (start_next) {
        if (!answer.slverr) h.error("START accepted" + when);
        if (offset < int(start_at.size())) start_at[size_t(offset)] = true;
      } else {
        if (answer.slverr) h.error("STATUS read refused" + when);
        if (!(answer.rdata & kStatusError)) h.error("STATUS.ERROR clear" + when);
        if (!(answer.rdata & kStatusStartBlocked)) h.error("STATUS.START_BLOCKED clear" + when);
        if (answer.rdata & kStatusRunActive) h.error("STATUS.RUN_ACTIVE set" + when);
        if (offset < int(status_at.size())) status_at[size_t(offset)] = true;
      }
      start_next = !start_next;
    }
    for (int n = 0; n < 256; ++n) {
      h.tick();
      trace.step(h);
    }
    std::printf("LOG_CLEAR %d: error pair (0, 1) in %d of %d cycles, last in cycle %d\n", round,
                trace.clear_cycles, trace.cycles, trace.last_clear);
    if (trace.broken) h.error("error pair not complementary after LOG_CLEAR");
    if (trace.touched) h.error("the partition was touched after LOG_CLEAR");
    if (trace.clear_cycles)
      h.error("error pair at (0, 1) in cycle " + std::to_string(trace.last_clear) +
              " of the LOG_CLEAR trace");
    expect_logged_again(h, cause, round ? "after a later LOG_CLEAR" : "after LOG_CLEAR");
    if (!h.apb(true, kRegCtrl, kCtrlStart).slverr) h.error("START accepted after LOG_CLEAR");
    h.ticks(1000 << (round / 2));
  }

  // The rounds must have reached every cycle of the window
  for (int offset = 2; offset < 2 + kClearWindow; ++offset)
    if (!start_at[size_t(offset)] || !status_at[size_t(offset)])
      h.error("test setup: cycle " + std::to_string(offset) +
              " after LOG_CLEAR not reached by a START and a STATUS read");
}

// rst_n alone, then the log is empty and stays so
void reset_and_expect_clear(Harness& h) {
  h.release_bits();
  h.set_rst_n(false);
  h.ticks(4);
  h.set_rst_n(true);
  h.ticks(4);
  for (int round = 0; round < 2; ++round) {
    Log log = read_log(h);
    std::printf("after rst_n: RESULT 0x%02x CAUSE 0x%05x STATUS 0x%08x\n", log.result, log.cause,
                log.status);
    expect_eq(h, "RESULT after rst_n", log.result, 0);
    expect_eq(h, "CAUSE after rst_n", log.cause, 0);
    expect_eq(h, "STATUS.ERROR and START_BLOCKED after rst_n",
              log.status & (kStatusError | kStatusStartBlocked), 0);
    expect_error_pair(h, false);
    h.ticks(512);
  }
}

// A manufacturing run without a tester, which must end complete
void expect_mfg_complete(Harness& h, const RunSpec& spec, const CaptureCfg& cap) {
  configure(h, spec);
  if (!h.write(kRegCapture, capture_bits(cap))) h.error("CAPTURE write refused");
  h.allowed_captures = {cap};
  start(h);
  h.wait_run_end(200000);
  h.ticks(16);
  Log log = read_log(h);
  std::printf("manufacturing run: RESULT 0x%02x CAUSE 0x%05x\n", log.result, log.cause);
  expect_eq(h, "RESULT of the manufacturing run", log.result, kResultComplete);
  expect_eq(h, "CAUSE of the manufacturing run", log.cause, 0);
  expect_error_pair(h, false);
  expect_idle_outputs(h);
  if (!h.handoff_done) h.error("reset handoff did not complete");
}

enum class Fix { kFlipWord, kFlipTester, kTrain, kSelection };

struct StickyCase {
  const char* test;
  Fix fix;
  bool mfg;
  uint32_t cause;
};

const StickyCase kStickyCases[] = {
    {"probe_sticky_parity", Fix::kFlipWord, false, kCauseMisrParity},
    {"probe_sticky_parity_mfg", Fix::kFlipTester, true, kCauseMisrParity},
    {"probe_sticky_train", Fix::kTrain, false, kCauseCountMismatch},
    {"probe_sticky_train_mfg", Fix::kTrain, true, kCauseCountMismatch},
    {"probe_sticky_toggle", Fix::kSelection, false, kCauseConfigCopy},
};

// One fault of each check in a run of two intervals of four patterns at
// L = 16, then START, LOG_CLEAR, trst_n and rst_n. The flips are single upsets that
// are gone long before the LOG_CLEAR, so only the check's own flag can bring
// the cause back, and it keeps the error pair at (1, 0) from the fault to
// rst_n. After rst_n the same run passes, or completes.
int test_sticky(const TestContext& t) {
  const StickyCase* probe = nullptr;
  for (const StickyCase& entry : kStickyCases)
    if (t.name == entry.test) probe = &entry;
  if (!probe) return 1;
  std::mt19937_64 rng(t.seed);
  const int length = 16, patterns = 4;
  const CaptureCfg setting{2, 1, false, 2};
  RunSpec spec = probe_spec(rng, t.seed, length, patterns, {setting, setting}, {0, 3});
  spec.cfg.mode = probe->mfg;
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  const char* path = probe->fix == Fix::kFlipWord     ? kWordPath
                     : probe->fix == Fix::kFlipTester ? kTesterPath
                     : probe->fix == Fix::kTrain      ? kCapturePath
                                                      : kSelectionPath;
  if (!needs(h, path)) return h.errors();
  h.strict_timing = false;
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  if (probe->mfg) {
    if (!h.write(kRegCapture, capture_bits(setting))) h.error("CAPTURE write refused");
    h.allowed_captures = {setting};
  }

  // A second B pulse in every train, from the first one on
  if (probe->fix == Fix::kTrain) {
    h.mark_upset();
    if (!h.hold_bit(kCapturePath, 2, true)) h.error("could not hold the capture setting");
  }
  start(h);
  ErrorWatch watch(h);
  uint64_t detection = 0;
  if (probe->fix == Fix::kTrain) {
    uint64_t window_shifts = uint64_t(length);
    if (!h.wait_for([&] { return h.shifts_this_run > window_shifts || h.rh_req(); }, 100000,
                    "the second window"))
      return h.errors();
    detection = h.last_shift_cycle;
  } else {
    // Interval 1 for the selection, whose share is 3, or the second window
    uint64_t target = probe->fix == Fix::kSelection ? uint64_t(patterns * length + 2)
                                                    : uint64_t(length + length / 2);
    if (!h.wait_for([&] { return h.shifts_this_run >= target; }, 100000, "the upset point"))
      return h.errors();
    h.ticks(2);
    if (h.rh_req_rise_count) h.error("rh_req rose before the upset");
    h.mark_upset();
    bool done = false;
    if (probe->fix == Fix::kSelection) {
      uint8_t held = held_groups(1, 0, 3);
      int group = 0;
      while (held >> group & 1) ++group;
      done = h.hold_bit(kSelectionPath, group, true);
    } else {
      done = h.flip_bit(path, probe->fix == Fix::kFlipWord ? 41 : 3);
    }
    if (!done) h.error("could not upset " + std::string(path));
    detection = h.cycle();
  }
  if (!h.wait_for([&] { return h.rh_req(); }, 4000, "rh_req after the fault")) return h.errors();
  expect_bound(h, detection, "fault");
  StopExpect stop{kResultBistFault, probe->cause};
  stop.max_cycles = 100000;
  expect_stopped_run(h, stop);

  // A stuck setting or selection stays until rst_n, as a broken flop would
  expect_sticky(h, probe->cause);

  // trst_n alone leaves the controller's log as it is
  h.set_trst_n(false);
  h.ticks(8);
  h.set_trst_n(true);
  h.ticks(8);
  expect_logged_again(h, probe->cause, "after trst_n");
  watch.finish("rst_n");
  reset_and_expect_clear(h);
  std::printf("--- the same run after rst_n\n");
  if (probe->mfg) {
    expect_mfg_complete(h, spec, setting);
  } else {
    load_image(h, spec);
    configure(h, spec);
    start(h);
    h.wait_run_end(200000);
    h.ticks(16);
    expect_model(h, read_log(h), spec);
    expect_idle_outputs(h);
  }
  return h.errors();
}

// A sticky cause 13, the block unowned, and a TAP START whose scan is swept
// against an APB LOG_CLEAR, so that the LOG_CLEAR lands before, on and after
// the edge where the register file serves the START. The START must be
// refused every time, because the cause is logged again, and the error pair
// must never read (0, 1).
int test_sticky_tap_start(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const CaptureCfg setting{1, 1, false, 0};
  RunSpec spec = probe_spec(rng, t.seed, 8, 2, {setting}, {0});
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  if (!needs(h, kWordPath)) return h.errors();
  h.strict_timing = false;
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  if (!h.wait_for([&] { return h.shifts_this_run >= 12; }, 100000, "the second window"))
    return h.errors();
  h.mark_upset();
  ErrorWatch watch(h);
  if (!h.flip_bit(kWordPath, 9)) h.error("could not flip the compactor word");
  StopExpect stop{kResultBistFault, kCauseMisrParity};
  stop.max_cycles = 100000;
  expect_stopped_run(h, stop);
  if (!h.write(kRegCtrl, kCtrlRelease)) h.error("RELEASE refused");

  Jtag jtag(h);
  jtag.idle(2);
  jtag.select_reg_access();
  const uint64_t start_command = reg_access_command(true, kRegCtrl, kCtrlStart);
  const uint64_t clear_command = reg_access_command(true, kRegCtrl, kCtrlLogClear);

  // One scan from a fixed clk phase, Update-DR and Run-Test/Idle with tck
  // stopped, the APB LOG_CLEAR started offset edges after Exit1-DR (none
  // when negative). Returns the first edge after Exit1-DR with the error
  // pair clear (none expected), and whether every q_reqn fell.
  auto scan = [&](uint64_t command, int offset, int& clear_at, bool& started) {
    while (h.cycle() % 8) h.tick();
    jtag.clock(true, false);
    jtag.clock(false, false);
    jtag.clock(false, false);
    for (int n = 0; n < kRegAccessLength; ++n)
      jtag.clock(n == kRegAccessLength - 1, (command >> n) & 1, true);
    jtag.clock(true, false);
    jtag.clock(false, false);
    uint64_t anchor = 0;
    clear_at = -1;
    started = false;
    while (!jtag.queue_empty() || !h.apb_done() || (anchor && h.cycle() < anchor + 80)) {
      if (anchor && offset >= 0 && h.cycle() == anchor + uint64_t(offset))
        h.start_apb(true, kRegCtrl, kCtrlLogClear);
      h.tick();
      if (!anchor && jtag.state() == TapState::kExit1Dr) anchor = h.cycle();
      if (anchor && clear_at < 0 && !h.safe_err_p()) clear_at = int(h.cycle() - anchor);
      started = started || h.q_reqn() != (1u << kNumQPorts) - 1;
    }
    jtag.take_samples();
    if (offset >= 0 && h.apb_last().slverr) h.error("APB LOG_CLEAR refused");
    for (int poll = 0; poll < 50; ++poll) {
      jtag.idle(2);
      TapCapture answer = jtag.scan_command(kNoopCommand);
      if (!answer.busy) return answer;
    }
    h.error("REG_ACCESS stayed BUSY");
    return TapCapture{};
  };

  int tap_clear = -1;
  bool started = false;
  TapCapture answer = scan(clear_command, -1, tap_clear, started);
  if (answer.error) h.error("TAP LOG_CLEAR refused");
  if (tap_clear >= 0)
    h.error("the TAP LOG_CLEAR let the error pair read (0, 1) " + std::to_string(tap_clear) +
            " edges after Exit1-DR");
  int refused = 0;
  for (int offset = 0; offset <= 40; ++offset) {
    int apb_clear = -1;
    answer = scan(start_command, offset, apb_clear, started);
    std::printf("APB LOG_CLEAR from edge %d, error pair clear at %d, TAP START %s\n", offset,
                apb_clear, answer.error ? "refused" : "accepted");
    if (apb_clear >= 0)
      h.error("the APB LOG_CLEAR from edge " + std::to_string(offset) +
              " let the error pair read (0, 1)");
    if (!answer.error || started) {
      h.error("TAP START accepted with the APB LOG_CLEAR at edge " + std::to_string(offset) +
              " after Exit1-DR");
      break;
    }
    ++refused;
    expect_logged_again(h, kCauseMisrParity, "after the sweep step");
  }
  std::printf("%d TAP STARTs refused\n", refused);
  watch.finish("the end of the sweep");
  return h.errors();
}

// A compactor upset with no run active, after a run that passed: a BIST
// fault logged without a handoff, START blocked, and LOG_CLEAR logs it again
int test_parity_idle(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const CaptureCfg setting{3, 2, true, 4};
  RunSpec spec = probe_spec(rng, t.seed, 8, 3, {setting, setting}, {5, 2});
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  if (!needs(h, kTesterPath)) return h.errors();
  h.strict_timing = false;
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  h.wait_run_end(200000);
  h.ticks(16);
  expect_model(h, read_log(h), spec);
  if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
  h.ticks(100);
  const uint64_t rises = h.rh_req_rise_count, clamps = h.clamp_rise_count;

  h.mark_upset();
  ErrorWatch watch(h);
  if (!h.flip_bit(kTesterPath, 6)) h.error("could not flip the tester level");
  PairTrace trace;
  for (int n = 0; n < 400; ++n) {
    h.tick();
    trace.step(h);
  }
  std::printf("error pair (0, 1) in %d of %d cycles after the upset\n", trace.clear_cycles,
              trace.cycles);
  if (trace.touched) h.error("the partition was touched after an upset with no run active");
  expect_eq(h, "rh_req rises", h.rh_req_rise_count, rises);
  expect_eq(h, "clamp_en rises", h.clamp_rise_count, clamps);
  expect_logged_again(h, kCauseMisrParity, "after the upset");
  expect_sticky(h, kCauseMisrParity);
  watch.finish("rst_n");
  reset_and_expect_clear(h);
  load_image(h, spec);
  configure(h, spec);
  start(h);
  h.wait_run_end(200000);
  h.ticks(16);
  expect_model(h, read_log(h), spec);
  return h.errors();
}

// Late faults

// The selection bit of one group stuck at 0 from the start. Interval 0 holds
// nothing, so nothing shows there. Interval 1 holds one group per pattern,
// and the fault shows in the first pattern that holds this group, which is
// the third of the interval or later.
int test_toggle_later_pattern(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int length = 8, patterns = 8, share = 1;
  const CaptureCfg setting{1, 2, false, 1};
  int group = -1, first = -1;
  for (int g = 0; g < kChainGroups; ++g) {
    int p = 0;
    while (p < patterns && !(held_groups(1, p, share) >> g & 1)) ++p;
    if (p < patterns && p > first) {
      first = p;
      group = g;
    }
  }
  std::printf("group %d is first held by pattern %d of interval 1\n", group, first);
  RunSpec spec = probe_spec(rng, t.seed, length, patterns, {setting, setting}, {0, share});
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  if (first < 2) h.error("test setup: no group first held after pattern 1");
  if (!needs(h, kSelectionPath) || h.errors()) return h.errors();
  h.strict_timing = false;
  h.record_shift_windows = true;
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  h.mark_upset();
  if (!h.hold_bit(kSelectionPath, group, false)) h.error("could not hold the selection bit");
  start(h);

  const size_t window = size_t(patterns + first);
  if (!h.wait_for([&] { return h.rh_req() || h.shift_windows.size() > window; }, 200000,
                  "the window of the first held pattern"))
    return h.errors();
  if (h.rh_req_rise_count) {
    h.error("rh_req rose before the window that holds the group, after " +
            std::to_string(h.shifts_this_run) + " shifts");
  } else {
    uint64_t window_start = h.shift_windows[window].first_shift_cycle;
    if (!h.wait_for([&] { return h.rh_req(); }, 4000, "rh_req")) return h.errors();
    expect_bound(h, window_start, "first shift of the window that holds the group");
    expect_eq(h, "windows begun at rh_req", h.shift_windows.size(), window + 1);
  }
  StopExpect stop{kResultBistFault, kCauseConfigCopy};
  stop.max_cycles = 100000;
  Log log = expect_stopped_run(h, stop);
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  expect_eq(h, "class of interval 0", class_code(log.class_lo, 0), uint32_t(p.interval_class[0]));
  return h.errors();
}

// Holds a selection bit at 1 on a group that the current pattern does not
// hold, or at 0 on one that it holds, and waits for the exit
void upset_selection(Harness& h, int interval, int pattern, int share, bool extra,
                     uint64_t& fault_cycle) {
  uint8_t held = held_groups(interval, pattern, share);
  int group = 0;
  while (group < kChainGroups && bool(held >> group & 1) == extra) ++group;
  std::printf("pattern %d of interval %d holds 0x%02x, %s group %d\n", pattern, interval, held,
              extra ? "adding" : "dropping", group);
  if (h.rh_req_rise_count) h.error("rh_req rose before the upset");
  h.mark_upset();
  if (group >= kChainGroups || !h.hold_bit(kSelectionPath, group, extra))
    h.error("could not hold the selection bit");
  fault_cycle = h.cycle();
}

// A selection bit upset in the retry of interval 1, whose share is 5, in the
// window that loads pattern 0 again: one run adds a group, one drops one
int test_toggle_retry(const TestContext& t) {
  int errors = 0;
  for (int extra = 0; extra < 2; ++extra) {
    std::mt19937_64 rng(t.seed + uint64_t(extra));
    const int length = 8, patterns = 3;
    RunSpec spec = probe_spec(rng, t.seed, length, patterns,
                              {CaptureCfg{2, 2, true, 3}, CaptureCfg{4, 1, false, 6},
                               CaptureCfg{1, 4, true, 0}},
                              {2, 5, 3});
    spec.cfg.retry_limit = 1;
    pick_intermittent_fault(spec, rng, 1, patterns, 2 * patterns - 1);
    RunPrediction p = predict_timing(spec, true);
    std::printf("--- %s a group, model RESULT %d\n", extra ? "adding" : "dropping", p.result);
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    if (p.result != kResultIntermittent) h.error("test setup: no intermittent fault found");
    if (!needs(h, kSelectionPath) || h.errors()) return errors + h.errors();
    h.strict_timing = false;
    h.record_shift_windows = true;
    load_image(h, spec);
    h.power_on_reset();
    configure(h, spec);
    start(h);
    uint64_t retry_cycle = 0;
    if (!wait_pattern_zero(h, spec.records[1].seed, 2, retry_cycle)) return errors + h.errors();
    std::printf("the retry loads pattern 0 of interval 1 at cycle %llu\n",
                (unsigned long long)retry_cycle);
    h.ticks(9);
    uint64_t fault_cycle = 0;
    upset_selection(h, 1, 0, 5, extra, fault_cycle);
    if (!h.wait_for([&] { return h.rh_req(); }, 4000, "rh_req after the upset"))
      return errors + h.errors();
    expect_bound(h, fault_cycle, "upset in the retry");
    StopExpect stop{kResultBistFault, kCauseMismatch | kCauseConfigCopy};
    stop.max_cycles = 100000;
    Log log = expect_stopped_run(h, stop);
    h.release_bits();
    expect_eq(h, "class of interval 0", class_code(log.class_lo, 0), uint32_t(p.interval_class[0]));
    expect_eq(h, "class of interval 1", class_code(log.class_lo, 1), 0);
    expect_eq(h, "RETRIES", log.retries, p.retries_reg);
    errors += h.errors();
  }
  return errors;
}

// A selection bit upset in the diagnostic re-run of interval 1, share 5, in
// the window that loads pattern 2. The re-run ends early, so it sets no
// DIAG_RUN or DIAG_CLEAN bit, the FIFO keeps what the re-run pushed before,
// and interval 1 stays a fail.
int test_toggle_diag(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int length = 8, patterns = 4;
  RunSpec spec = probe_spec(rng, t.seed, length, patterns,
                            {CaptureCfg{3, 3, false, 5}, CaptureCfg{2, 4, true, 2}}, {4, 5});
  spec.cfg.diag_en = true;
  spec.cfg.retry_limit = 0;
  good_diag_table(spec.cfg, spec.records, spec.part);
  place_tables(spec.records);
  bool found = pick_fault(spec, rng, patterns, 1 << 30, kResultFail);
  RunPrediction p = predict_timing(spec, true);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  if (!found) h.error("test setup: no fault that fails interval 1");
  if (p.diag_rerun_windows.empty()) h.error("test setup: the model runs no re-run");
  if (!needs(h, kSelectionPath) || h.errors()) return h.errors();
  std::printf("model: RESULT %d DIAG_RUN 0x%08x, %zu FIFO entries\n", p.result, p.diag_run,
              p.fifo.size());
  h.strict_timing = false;
  h.record_shift_windows = true;
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  uint64_t rerun_cycle = 0;
  if (!wait_pattern_zero(h, spec.records[1].seed, 2, rerun_cycle)) return h.errors();
  const uint64_t shifts = h.shifts_this_run;
  if (!h.wait_for([&] { return h.shifts_this_run >= shifts + uint64_t(2 * length + 3); }, 20000,
                  "the re-run window of pattern 2"))
    return h.errors();
  uint64_t fault_cycle = 0;
  upset_selection(h, 1, 2, 5, true, fault_cycle);
  if (!h.wait_for([&] { return h.rh_req(); }, 4000, "rh_req after the upset")) return h.errors();
  expect_bound(h, fault_cycle, "upset in the re-run");
  StopExpect stop{kResultBistFault, kCauseMismatch | kCauseConfigCopy};
  stop.max_cycles = 100000;
  Log log = expect_stopped_run(h, stop);
  h.release_bits();
  expect_eq(h, "CLASS_LO", log.class_lo, p.class_lo);
  expect_eq(h, "DIAG_RUN", h.read(kRegDiagRun), 0);
  expect_eq(h, "DIAG_CLEAN", h.read(kRegDiagClean), 0);
  std::vector<DiagEntry> seen = drain_fifo(h);
  std::printf("%zu FIFO entries\n", seen.size());
  bool prefix = seen.size() <= p.fifo.size();
  for (size_t n = 0; prefix && n < seen.size(); ++n) prefix = seen[n] == p.fifo[n];
  if (!prefix) h.error("FIFO is not a prefix of the model's entries");
  return h.errors();
}

// A selection bit held at 1 where nothing may be held: from shift 2 of a
// BIST run's flush window, and from the start of a manufacturing run. The
// held group is a BIST fault with cause 15 at its next step.
int test_toggle_no_hold(const TestContext& t) {
  int errors = 0;
  for (int mfg = 0; mfg < 2; ++mfg) {
    std::mt19937_64 rng(t.seed + uint64_t(mfg));
    const int length = 8, patterns = 3, intervals = 2, group = 2;
    RunSpec spec = probe_spec(rng, t.seed, length, patterns,
                              {CaptureCfg{2, 1, true, 1}, CaptureCfg{1, 2, false, 4}}, {3, 5});
    spec.cfg.mode = mfg;
    std::printf("--- %s\n", mfg ? "manufacturing run" : "BIST flush window");
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    if (!needs(h, kSelectionPath)) return errors + h.errors();
    h.strict_timing = false;
    h.record_shift_windows = true;
    load_image(h, spec);
    h.power_on_reset();
    configure(h, spec);
    if (mfg) {
      if (!h.write(kRegCapture, capture_bits(CaptureCfg{1, 1, false, 0})))
        h.error("CAPTURE write refused");
      h.allowed_captures = {CaptureCfg{1, 1, false, 0}};
    } else {
      start(h);
      const uint64_t flush = uint64_t(intervals * patterns * length + 2);
      if (!h.wait_for([&] { return h.shifts_this_run >= flush; }, 200000, "the flush window"))
        return errors + h.errors();
      if (h.rh_req_rise_count) h.error("rh_req rose before the upset");
    }
    h.mark_upset();
    if (!h.hold_bit(kSelectionPath, group, true)) h.error("could not hold the selection bit");
    const uint64_t fault_cycle = h.cycle();
    if (mfg) start(h);
    if (!h.wait_for([&] { return h.rh_req(); }, 20000, "rh_req after the upset"))
      return errors + h.errors();
    std::printf("%llu shifts at rh_req\n", (unsigned long long)h.shifts_this_run);
    if (!mfg) expect_bound(h, fault_cycle, "upset in the flush window");
    if (mfg && !h.shift_windows.empty()) {
      // The first shift after the hold is the first step that may show it
      expect_bound(h, h.shift_windows[0].first_shift_cycle, "first shift of the run");
    }
    StopExpect stop{kResultBistFault, kCauseConfigCopy};
    stop.max_cycles = 100000;
    expect_stopped_run(h, stop);
    h.release_bits();
    errors += h.errors();
  }
  return errors;
}

// An interval whose record differs from its neighbours in one field, with
// that field's bit stuck at the neighbours' value. Only interval 1's trains
// change, so the first check that can fire is at the first shift after
// interval 1's first train. A stuck bit that leaves the train as it was
// (A first, stagger 0 against 1, whose B pulse lands on the same B edge)
// is no train fault, and the run must pass.
struct FieldCase {
  const char* what;
  CaptureCfg outer, inner;
  int bit;
};

const FieldCase kFieldCases[] = {
    {"A pulses", {3, 2, false, 1}, {2, 2, false, 1}, 0},
    {"B pulses", {1, 4, true, 2}, {1, 2, true, 2}, 3},
    {"order", {2, 3, true, 3}, {2, 3, false, 3}, kBFirstBit},
    {"stagger", {2, 2, true, 2}, {2, 2, true, 6}, kStaggerLowBit + 2},
    {"stagger, same train", {2, 3, false, 1}, {2, 3, false, 0}, kStaggerLowBit},
};

int test_capture_interval(const TestContext& t) {
  int errors = 0;
  for (const FieldCase& field : kFieldCases) {
    std::mt19937_64 rng(t.seed);
    const int length = 6, patterns = 3;
    RunSpec spec =
        probe_spec(rng, t.seed, length, patterns, {field.outer, field.inner, field.outer},
                   {1, 6, 0});
    uint32_t stuck = capture_bits(field.outer);
    CaptureCfg forced = capture_of((capture_bits(field.inner) & ~(1u << field.bit)) |
                                   (stuck & 1u << field.bit));
    auto wanted = capture_schedule(field.inner, kScanEnK);
    std::printf("--- %s: interval 1 asks %s, the stuck bit makes it %s\n", field.what,
                capture_text(field.inner).c_str(), capture_text(forced).c_str());
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    if (!needs(h, kCapturePath)) return errors + h.errors();
    h.strict_timing = false;
    h.record_shift_windows = true;
    load_image(h, spec);
    h.allowed_captures.push_back(forced);
    h.power_on_reset();
    configure(h, spec);
    h.mark_upset();
    if (!h.hold_bit(kCapturePath, field.bit, stuck >> field.bit & 1))
      h.error("could not hold the capture bit");
    start(h);
    h.wait_run_end(200000);
    h.ticks(16);
    Log log = read_log(h);
    h.release_bits();

    // The expectation follows from the train the partition saw: the
    // record's train passes, any other is a BIST fault at the next shift
    const size_t first_train = size_t(patterns);
    for (size_t w = 0; w < first_train && w < h.windows.size(); ++w)
      expect_train(h, h.windows[w].pulses, field.outer, "interval 0's train " + std::to_string(w));
    if (h.windows.size() <= first_train) {
      h.error("the run ended before interval 1's first train, after " +
              std::to_string(h.shifts_this_run) + " shifts");
    } else if (same_train(h.windows[first_train].pulses, wanted)) {
      std::printf("interval 1's first train is its record's\n");
      expect_model(h, log, spec);
      expect_idle_outputs(h);
    } else {
      const CaptureWindow& train = h.windows[first_train];
      std::printf("interval 1's first train is%s, its record's%s\n",
                  train_text(train.pulses).c_str(), train_text(wanted).c_str());
      expect_eq(h, "RESULT", result_code(log.result), kResultBistFault);
      expect_eq(h, "CAUSE", log.cause, kCauseCountMismatch);
      expect_eq(h, "rh_req rises", h.rh_req_rise_count, 1);
      if (!h.handoff_done) h.error("reset handoff did not complete");
      expect_idle_outputs(h);
      expect_error_pair(h, true);
      expect_eq(h, "windows begun", h.shift_windows.size(), first_train + 2);
      if (h.shift_windows.size() == first_train + 2) {
        uint64_t deviation =
            train.last_shift_cycle + uint64_t(first_difference(train.pulses, wanted));
        long long from_train = (long long)h.rh_req_rise_cycle - (long long)deviation;
        std::printf("first wrong pulse edge at cycle %llu, %lld cycles before rh_req\n",
                    (unsigned long long)deviation, from_train);
        metric("train_to_rh_req_cycles", from_train);
        if (from_train > kBound) h.error("wrong train to rh_req over 256 cycles");
        expect_bound(h, h.shift_windows[first_train + 1].first_shift_cycle,
                     "first shift after the wrong train");
      }
    }
    errors += h.errors();
  }
  return errors;
}

// A wrong train followed by a droop pause of 600 cycles. The check comes at
// the first shift after the resume, so the bound is measured from there, and
// the time from the wrong train is printed.
int test_capture_droop(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int length = 6, patterns = 3, pause = 600;
  const CaptureCfg setting{2, 1, false, 2};
  RunSpec spec = probe_spec(rng, t.seed, length, patterns, {setting, setting}, {0, 4});
  CaptureCfg forced = setting;
  forced.pulses_b = 2;
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  if (!needs(h, kCapturePath)) return h.errors();
  h.strict_timing = false;
  h.record_shift_windows = true;
  load_image(h, spec);
  h.allowed_captures.push_back(forced);
  h.power_on_reset();
  configure(h, spec);
  h.mark_upset();
  if (!h.hold_bit(kCapturePath, 2, true)) h.error("could not hold the capture bit");
  start(h);
  // The warning rises on the last shift edge of the first window, so that
  // the slot decision after the train sees it through the synchronizer
  if (!h.wait_for(
          [&] {
            return h.rh_req() || (h.shifts_this_run == uint64_t(length) &&
                                  h.cycle() == h.last_shift_cycle);
          },
          100000, "the first train"))
    return h.errors();
  std::printf("droop warning from cycle %llu, last shift at %llu\n", (unsigned long long)h.cycle(),
              (unsigned long long)h.last_shift_cycle);
  h.droop_warn = true;
  h.ticks(pause);
  h.droop_warn = false;
  if (h.rh_req_rise_count) h.error("rh_req rose during the droop pause");
  if (!h.wait_for([&] { return h.rh_req(); }, 20000, "rh_req after the resume")) return h.errors();
  if (h.shift_windows.size() < 2) {
    h.error("rh_req rose before the second window");
    return h.errors();
  }
  const CaptureWindow& train = h.windows[0];
  auto wanted = capture_schedule(setting, kScanEnK);
  if (same_train(train.pulses, wanted))
    h.error("the stuck bit left the first train as its record's");
  uint64_t deviation = train.last_shift_cycle + uint64_t(first_difference(train.pulses, wanted));
  long long from_train = (long long)h.rh_req_rise_cycle - (long long)deviation;
  std::printf("wrong train at cycle %llu, %lld cycles before rh_req, across the pause\n",
              (unsigned long long)deviation, from_train);
  metric("train_to_rh_req_cycles", from_train);
  expect_bound(h, h.shift_windows[1].first_shift_cycle, "first shift after the resume");
  StopExpect stop{kResultBistFault, kCauseCountMismatch};
  stop.max_cycles = 100000;
  expect_stopped_run(h, stop);
  return h.errors();
}

// A wrong train in interval 1 of three one-pattern intervals, with the last
// word of record 2 answered 500 cycles late, so that window 2 waits for its
// record. The check comes at window 2's first shift, after the wait.
int test_capture_record_wait(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int length = 4, patterns = 1, late = 500;
  const FieldCase& field = kFieldCases[0];
  RunSpec spec = probe_spec(rng, t.seed, length, patterns, {field.outer, field.inner, field.outer},
                            {2, 4, 6});
  uint32_t stuck = capture_bits(field.outer);
  auto wanted = capture_schedule(field.inner, kScanEnK);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  if (!needs(h, kCapturePath)) return h.errors();
  h.strict_timing = false;
  h.record_shift_windows = true;
  load_image(h, spec);
  h.otp.latency_of[kRecordBase + 2 * kRecordStride + kRecordWords - 1] = late;
  h.power_on_reset();
  configure(h, spec);
  h.mark_upset();
  if (!h.hold_bit(kCapturePath, field.bit, stuck >> field.bit & 1))
    h.error("could not hold the capture bit");
  start(h);
  if (!h.wait_for([&] { return h.rh_req(); }, 20000, "rh_req")) return h.errors();
  if (h.windows.size() < 2 || h.shift_windows.size() != 3) {
    h.error("rh_req rose with " + std::to_string(h.shift_windows.size()) +
            " windows begun, expected 3");
    return h.errors();
  }
  const CaptureWindow& train = h.windows[1];
  if (same_train(train.pulses, wanted)) h.error("the stuck bit left interval 1's train as it was");
  uint64_t deviation = train.last_shift_cycle + uint64_t(first_difference(train.pulses, wanted));
  long long from_train = (long long)h.rh_req_rise_cycle - (long long)deviation;
  long long wait = (long long)h.shift_windows[2].first_shift_cycle - (long long)deviation;
  std::printf("wrong train at cycle %llu, window 2 after %lld cycles, rh_req after %lld\n",
              (unsigned long long)deviation, wait, from_train);
  metric("train_to_rh_req_cycles", from_train);
  if (wait < late) h.error("window 2 did not wait for its record");
  expect_bound(h, h.shift_windows[2].first_shift_cycle, "first shift after the record wait");
  StopExpect stop{kResultBistFault, kCauseCountMismatch};
  stop.max_cycles = 100000;
  expect_stopped_run(h, stop);
  h.release_bits();
  return h.errors();
}

// A wrong first train of interval 1 in the boundary window, whose unload
// ends interval 0 with a mismatch. With STOP_ON_FAIL the stop can come
// before the next shift, and then the train is not checked and the run is a
// fail. With a retry the next shift is the retry's first, and the check is
// made there, against the setting the train started with.
int test_capture_stop_retry(const TestContext& t) {
  int errors = 0;
  for (int retry = 0; retry < 2; ++retry) {
    std::mt19937_64 rng(t.seed + uint64_t(retry));
    const int length = 6, patterns = 3;
    const FieldCase& field = kFieldCases[2];
    RunSpec spec = probe_spec(rng, t.seed, length, patterns, {field.outer, field.inner}, {1, 3});
    uint32_t stuck = capture_bits(field.outer);
    auto wanted = capture_schedule(field.inner, kScanEnK);
    bool found = false;
    if (retry) {
      spec.cfg.retry_limit = 1;
      pick_intermittent_fault(spec, rng, 0, 0, patterns - 1);
      found = predict_timing(spec, true).result == kResultIntermittent &&
              predict_timing(spec, false).result == kResultIntermittent;
    } else {
      spec.cfg.stop_on_fail = true;
      found = pick_fault(spec, rng, 0, 1 << 30, kResultFail);
    }
    std::printf("--- %s after interval 1's first train\n", retry ? "retry" : "stop");
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    if (!found) h.error("test setup: no fault found for interval 0");
    if (!needs(h, kCapturePath) || h.errors()) return errors + h.errors();
    h.strict_timing = false;
    h.record_shift_windows = true;
    load_image(h, spec);
    h.allowed_captures.push_back(capture_of((capture_bits(field.inner) & ~(1u << field.bit)) |
                                            (stuck & 1u << field.bit)));
    h.power_on_reset();
    configure(h, spec);
    h.mark_upset();
    if (!h.hold_bit(kCapturePath, field.bit, stuck >> field.bit & 1))
      h.error("could not hold the capture bit");
    start(h);
    ShiftWatch again;
    again.target = phase_shift(spec.records[0].seed);
    if (!h.wait_for(
            [&] {
              again.step(h);
              return h.rh_req();
            },
            200000, "rh_req"))
      return errors + h.errors();
    const size_t boundary = size_t(patterns);
    const bool trained = h.windows.size() > boundary;
    const bool wrong = trained && !same_train(h.windows[boundary].pulses, wanted);
    std::printf("%zu trains, boundary train%s, %s\n", h.windows.size(),
                trained ? train_text(h.windows[boundary].pulses).c_str() : " none",
                wrong ? "wrong" : "its record's or absent");
    if (retry) {
      // Pattern 0 of interval 0 is loaded a second time by the retry
      if (!wrong) {
        h.error("test setup: no wrong train before the retry");
      } else if (again.seen < 2) {
        h.error("rh_req rose before the retry's first shift");
      } else {
        expect_bound(h, again.cycle, "the retry's first shift");
      }
      StopExpect stop{kResultBistFault, kCauseMismatch | kCauseCountMismatch};
      stop.max_cycles = 100000;
      expect_stopped_run(h, stop);
    } else {
      const bool shifted_after = h.shift_windows.size() > boundary + 1;
      std::printf("%s after the boundary train\n", shifted_after ? "a shift" : "no shift");
      h.wait_run_end(100000);
      h.ticks(16);
      Log log = read_log(h);
      if (shifted_after && wrong) {
        expect_eq(h, "RESULT", result_code(log.result), kResultBistFault);
        expect_eq(h, "CAUSE", log.cause, kCauseMismatch | kCauseCountMismatch);
      } else {
        expect_eq(h, "RESULT", result_code(log.result), kResultFail);
        expect_eq(h, "CAUSE", log.cause, kCauseMismatch);
      }
      expect_idle_outputs(h);
    }
    h.release_bits();
    errors += h.errors();
  }
  return errors;
}

// Manufacturing and BIST runs without rst_n between them, CAPTURE written
// before a BIST run that ignores it. A sequencer that keeps the last record's
// setting into a manufacturing run, or CAPTURE into a BIST run, is stood in
// for by holding capture_cfg_q at that value.
int test_capture_mode_change(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const CaptureCfg first{4, 1, true, 6}, last{1, 3, false, 5}, mfg_setting{3, 2, true, 1};
  RunSpec spec = probe_spec(rng, t.seed, 6, 2, {first, last}, {3, 7});
  RunSpec mfg = spec;
  mfg.cfg.mode = 1;
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  if (!needs(h, kCapturePath)) return h.errors();
  h.strict_timing = false;
  h.record_shift_windows = true;
  h.power_on_reset();
  auto clear = [&] {
    if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
  };

  std::printf("--- BIST run with CAPTURE set to %s\n", capture_text(mfg_setting).c_str());
  load_image(h, spec);
  configure(h, spec);
  if (!h.write(kRegCapture, capture_bits(mfg_setting))) h.error("CAPTURE write refused");
  start(h);
  h.wait_run_end(200000);
  h.ticks(16);
  expect_model(h, read_log(h), spec);
  clear();

  std::printf("--- manufacturing run after it\n");
  expect_mfg_complete(h, mfg, mfg_setting);
  clear();

  std::printf("--- manufacturing run with the last record's setting stuck\n");
  configure(h, mfg);
  if (!h.write(kRegCapture, capture_bits(mfg_setting))) h.error("CAPTURE write refused");
  h.allowed_captures = {mfg_setting, last};
  h.mark_upset();
  if (!hold_field(h, kCapturePath, capture_bits(last), (1u << kCaptureBits) - 1))
    h.error("could not hold the capture setting");
  start(h);
  if (!h.wait_for([&] { return h.rh_req(); }, 100000, "rh_req")) return h.errors();
  StopExpect stop{kResultBistFault, kCauseCountMismatch};
  stop.max_cycles = 100000;
  expect_stopped_run(h, stop);
  expect_changed_train(h, mfg_setting, "the first manufacturing train");
  expect_eq(h, "windows begun", h.shift_windows.size(), 2);
  if (h.shift_windows.size() == 2)
    expect_bound(h, h.shift_windows[1].first_shift_cycle, "first shift after the wrong train");
  reset_and_expect_clear(h);

  std::printf("--- manufacturing run after rst_n\n");
  expect_mfg_complete(h, mfg, mfg_setting);
  clear();

  std::printf("--- BIST run with CAPTURE's setting stuck\n");
  load_image(h, spec);
  h.allowed_captures.push_back(mfg_setting);
  configure(h, spec);
  if (!hold_field(h, kCapturePath, capture_bits(mfg_setting), (1u << kCaptureBits) - 1))
    h.error("could not hold the capture setting");
  start(h);
  if (!h.wait_for([&] { return h.rh_req(); }, 100000, "rh_req")) return h.errors();
  expect_stopped_run(h, stop);
  expect_changed_train(h, first, "the first BIST train");
  expect_eq(h, "windows begun", h.shift_windows.size(), 2);
  if (h.shift_windows.size() == 2)
    expect_bound(h, h.shift_windows[1].first_shift_cycle, "first shift after the wrong train");
  h.release_bits();
  return h.errors();
}

// Compactor upsets late in a run: in the hold after the flush window of a
// BIST run, in the first window of a retry, in the sync slots of a
// manufacturing run and in its flush window
enum class LateAt { kFlushHold, kRetry, kSync, kMfgFlush };

struct LateCase {
  const char* name;
  LateAt at;
  const char* path;
  int bit;
};

const LateCase kLateCases[] = {
    {"BIST hold after the flush window", LateAt::kFlushHold, kTesterPath, 1},
    {"first window of a retry", LateAt::kRetry, kWordPath, 50},
    {"manufacturing sync slots", LateAt::kSync, kTesterSoPath, 7},
    {"manufacturing flush window", LateAt::kMfgFlush, kTesterPath, 4},
};

int test_parity_late(const TestContext& t) {
  int errors = 0;
  for (const LateCase& late : kLateCases) {
    std::mt19937_64 rng(t.seed);
    const int length = 8, patterns = 3, intervals = 2;
    const bool mfg = late.at == LateAt::kSync || late.at == LateAt::kMfgFlush;
    RunSpec spec = probe_spec(rng, t.seed, length, patterns,
                              {CaptureCfg{1, 3, true, 4}, CaptureCfg{3, 1, false, 3}}, {6, 1});
    uint32_t expected = kCauseMisrParity;
    if (late.at == LateAt::kRetry) {
      spec.cfg.retry_limit = 2;
      pick_intermittent_fault(spec, rng, 0, 0, patterns - 1);
      expected |= kCauseMismatch;
    }
    spec.cfg.mode = mfg;
    std::printf("--- %s\n", late.name);
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    if (late.at == LateAt::kRetry && predict_timing(spec, true).result != kResultIntermittent)
      h.error("test setup: no intermittent fault found");
    if (!needs(h, late.path) || h.errors()) return errors + h.errors();
    h.strict_timing = false;
    h.record_shift_windows = true;
    load_image(h, spec);
    h.power_on_reset();
    configure(h, spec);
    if (mfg) {
      if (!h.write(kRegCapture, capture_bits(CaptureCfg{2, 2, false, 0})))
        h.error("CAPTURE write refused");
      h.allowed_captures = {CaptureCfg{2, 2, false, 0}};
    }
    start(h);
    const uint64_t all_shifts = uint64_t((intervals * patterns + 1) * length);
    bool reached = true;
    uint64_t cycle = 0;
    switch (late.at) {
      case LateAt::kFlushHold:
        reached = h.wait_for([&] { return h.shifts_this_run >= all_shifts; }, 200000,
                             "the last shift");
        h.ticks(12);
        break;
      case LateAt::kRetry:
        reached = wait_pattern_zero(h, spec.records[0].seed, 2, cycle);
        h.ticks(6);
        break;
      case LateAt::kSync:
        reached = h.wait_for([&] { return h.pins().tester_so == 0x5A; }, 20000, "a sync word");
        h.ticks(1);
        break;
      case LateAt::kMfgFlush:
        reached = h.wait_for([&] { return h.shifts_this_run >= all_shifts - 3; }, 200000,
                             "the flush window");
        break;
    }
    if (!reached) return errors + h.errors();
    if (h.rh_req_rise_count) h.error("rh_req rose before the upset");
    h.mark_upset();
    if (!h.flip_bit(late.path, late.bit)) h.error("could not flip " + std::string(late.path));
    const uint64_t fault_cycle = h.cycle();
    if (!h.wait_for([&] { return h.rh_req(); }, 4000, "rh_req after the upset"))
      return errors + h.errors();
    expect_bound(h, fault_cycle, "upset");
    StopExpect stop{kResultBistFault, expected};
    stop.max_cycles = 100000;
    stop.shifted = late.at != LateAt::kSync;
    if (late.at == LateAt::kSync) {
      // The handoff of a run stopped before its first shift is checked here
      h.wait_run_end(100000);
      h.ticks(16);
      Log log = read_log(h);
      expect_eq(h, "RESULT", result_code(log.result), kResultBistFault);
      expect_eq(h, "CAUSE", log.cause, expected);
      expect_eq(h, "rh_req rises", h.rh_req_rise_count, 1);
      expect_eq(h, "rh_ack after the run", h.resetctl.ack, 0);
      expect_idle_outputs(h);
      expect_error_pair(h, true);
    } else {
      expect_stopped_run(h, stop);
    }
    errors += h.errors();
  }
  return errors;
}

// Back-to-back runs

// Every legal capture setting once, two intervals a BIST run at L = 3 and
// P = 1, with every share, and a manufacturing run after every fourth BIST
// run with a CAPTURE setting of its own. One harness, no rst_n, LOG_CLEAR
// between runs. Each run must match the model with none of the three
// causes, and each train and held group set must be its own interval's.
int test_sequence_settings(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  std::vector<CaptureCfg> settings;
  for (int a = 1; a <= 4; ++a)
    for (int b = 1; b <= 4; ++b)
      for (int order = 0; order < 2; ++order)
        for (int stagger = 0; stagger <= 6; ++stagger)
          settings.push_back(CaptureCfg{a, b, bool(order), stagger});
  std::shuffle(settings.begin(), settings.end(), rng);
  const int length = 3, patterns = 1;
  RunSpec first = probe_spec(rng, t.seed, length, patterns, {settings[0], settings[1]}, {0, 0});
  Harness h(t.argc, t.argv, t.seed, first.part);
  h.strict_timing = false;
  h.record_shift_windows = true;
  h.power_on_reset();
  int bist_runs = 0, mfg_runs = 0, failing = 0;
  for (size_t n = 0; n + 1 < settings.size() && failing < 3; n += 2) {
    const int before = h.errors();
    const int run = int(n / 2);
    std::vector<int> shares = {(run * 3) % 8, 7 - run % 8};
    RunSpec spec =
        probe_spec(rng, t.seed, length, patterns, {settings[n], settings[n + 1]}, shares);
    load_image(h, spec);
    configure(h, spec);
    if (!h.write(kRegCapture, capture_bits(settings[settings.size() - 1 - n])))
      h.error("CAPTURE write refused");
    start(h);
    h.wait_run_end(100000);
    h.ticks(16);
    expect_model(h, read_log(h), spec);
    expect_idle_outputs(h);
    ++bist_runs;
    for (int i = 0; i < 2; ++i) {
      const IntervalRecord& record = spec.records[size_t(i)];
      if (size_t(i) < h.windows.size() &&
          !same_train(h.windows[size_t(i)].pulses, capture_schedule(record.cap, kScanEnK)))
        h.error("train of interval " + std::to_string(i) + " differs from " +
                capture_text(record.cap));
      if (size_t(i) < h.shift_windows.size() &&
          h.shift_windows[size_t(i)].constant_groups() != held_groups(i, 0, record.low_toggle))
        h.error("held groups of interval " + std::to_string(i) + " differ from share " +
                std::to_string(record.low_toggle));
    }
    if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
    if (run % 4 == 3) {
      RunSpec mfg = spec;
      mfg.cfg.mode = 1;
      mfg.cfg.retry_limit = 3;
      mfg.cfg.diag_en = true;
      expect_mfg_complete(h, mfg, settings[settings.size() - 2 - n]);
      if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
      ++mfg_runs;
    }
    if (h.errors() != before) {
      std::printf("failing run %d: %s, %s, shares %d %d\n", run,
                  capture_text(settings[n]).c_str(), capture_text(settings[n + 1]).c_str(),
                  shares[0], shares[1]);
      ++failing;
    }
  }
  std::printf("%d BIST runs and %d manufacturing runs\n", bist_runs, mfg_runs);
  return h.errors();
}

// Runs that use up the retry and re-run orders of an interval, back to back.
// The order counts start again at each START, so the second run of the same
// failing interval must end as the first did, and a later run with other
// shares and settings must match the model as well.
int test_sequence_orders(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int length = 5, patterns = 2;
  RunSpec failing = probe_spec(rng, t.seed, length, patterns,
                               {CaptureCfg{4, 4, true, 6}, CaptureCfg{1, 1, false, 0}}, {7, 6});
  failing.cfg.retry_limit = 3;
  failing.cfg.diag_en = true;
  good_diag_table(failing.cfg, failing.records, failing.part);
  place_tables(failing.records);
  bool found = pick_fault(failing, rng, 0, 1 << 30, kResultFail);
  RunSpec single = failing;
  single.cfg.interval_last = 0;
  single.records.resize(1);
  std::vector<std::pair<const char*, RunSpec*>> runs = {
      {"two intervals, both failing", &failing},
      {"the same run again", &failing},
      {"one interval, failing", &single},
      {"one interval again", &single},
      {"two intervals once more", &failing},
  };
  Harness h(t.argc, t.argv, t.seed, faulty(failing));
  if (!found) h.error("test setup: no fault that fails");
  h.strict_timing = false;
  h.power_on_reset();
  for (auto& run : runs) {
    RunPrediction p = predict_timing(*run.second, true);
    std::printf("--- %s: model RESULT %d RETRIES 0x%x DIAG_RUN 0x%x\n", run.first, p.result,
                p.retries_reg, p.diag_run);
    load_image(h, *run.second);
    configure(h, *run.second);
    start(h);
    h.wait_run_end(400000);
    h.ticks(16);
    RunPrediction seen = expect_model(h, read_log(h), *run.second);
    expect_diag_log(h, seen);
    expect_idle_outputs(h);
    if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
  }
  return h.errors();
}

const bool registered = register_tests({
    {"probe_sticky_parity", test_sticky},
    {"probe_sticky_parity_mfg", test_sticky},
    {"probe_sticky_train", test_sticky},
    {"probe_sticky_train_mfg", test_sticky},
    {"probe_sticky_toggle", test_sticky},
    {"probe_parity_idle", test_parity_idle},
    {"probe_sticky_tap_start", test_sticky_tap_start},
    {"probe_toggle_later_pattern", test_toggle_later_pattern},
    {"probe_toggle_retry", test_toggle_retry},
    {"probe_toggle_diag", test_toggle_diag},
    {"probe_toggle_no_hold", test_toggle_no_hold},
    {"probe_capture_interval", test_capture_interval},
    {"probe_capture_droop", test_capture_droop},
    {"probe_capture_record_wait", test_capture_record_wait},
    {"probe_capture_stop_retry", test_capture_stop_retry},
    {"probe_capture_mode_change", test_capture_mode_change},
    {"probe_parity_late", test_parity_late},
    {"probe_sequence_settings", test_sequence_settings},
    {"probe_sequence_orders", test_sequence_orders},
});

}  // namespace

}  // namespace uvl
