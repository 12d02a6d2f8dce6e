// Stuck-at faults in a unit's gate netlist, one run each
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

#include "tests.h"
#include "verilated_vpi.h"

namespace {

int selected_site = -1;
int selected_value = 0;

}  // namespace

// Read by the instrumented netlist once, when the model is built
extern "C" int uvl_selffault_site() { return selected_site; }
extern "C" int uvl_selffault_value() { return selected_value; }

namespace uvl {

namespace {

struct SiteFault {
  long index;
  int site;
  int value;
  bool no_ack = false;  // the reset controller never acknowledges
};

// Fixed seed and geometry, so a fault's outcome depends on the fault alone
constexpr uint64_t kRunSeed = 1;
constexpr int kLength = 200;
constexpr int kIntervals = 4;
constexpr int kPatterns = 16;
constexpr uint64_t kWatchdogCycles = 200000;
constexpr uint64_t kPollCycles = 64;

// The specification lets RESULT read running for 34 cycles after the
// sequencer and the isolation unit are both idle. The ports do not show
// when that is, so the run allows 256 cycles from the partition's release.
constexpr uint64_t kSettleCycles = 256;

constexpr uint32_t kStatusRunActive = 1u << 2;
constexpr uint32_t kStatusIsolated = 1u << 3;
constexpr uint32_t kStatusError = 1u << 16;

// Watchdogs of the reference run, as a key-on configuration sets them
constexpr uint32_t kWdogQch = 4096;
constexpr uint32_t kWdogOtp = 1024;
constexpr uint32_t kWdogReset = 4096;
constexpr uint32_t kWdogProgress = 4096;

// Bound from an abort or a detected BIST fault to rh_req
constexpr uint64_t kHandoffBound = 256;

const char* argument(const TestContext& t, const char* prefix) {
  size_t length = std::strlen(prefix);
  for (int n = 1; n < t.argc; ++n)
    if (!std::strncmp(t.argv[n], prefix, length)) return t.argv[n] + length;
  return nullptr;
}

// Faults from +selffault_fault=SITE:VALUE or from +selffault_list=FILE, whose
// lines are "index site value", optionally followed by no_ack
bool read_faults(const TestContext& t, std::vector<SiteFault>& faults) {
  if (const char* text = argument(t, "+selffault_fault=")) {
    SiteFault fault{0, -1, 0, false};
    if (std::sscanf(text, "%d:%d", &fault.site, &fault.value) != 2) return false;
    faults.push_back(fault);
    return true;
  }
  const char* path = argument(t, "+selffault_list=");
  if (!path) return false;
  std::ifstream file(path);
  if (!file) return false;
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    SiteFault fault;
    if (!(fields >> fault.index >> fault.site >> fault.value)) return false;
    std::string option;
    if (fields >> option) {
      if (option != "no_ack") return false;
      fault.no_ack = true;
    }
    faults.push_back(fault);
  }
  return !faults.empty();
}

// The reference run of the campaign, a key-on run with every feature that a
// key-on run uses: four intervals with their own seed and capture setting,
// low toggle in intervals 1 and 3, per-pattern overrides in intervals 1 and
// 2, X sources that differ between intervals under the masks, and the
// test-point words that the reference partition's records carry
const CaptureCfg kReferenceCaptures[kIntervals] = {
    {1, 1, false, 0},
    {2, 3, true, 2},
    {4, 2, false, 5},
    {3, 4, true, 6},
};
constexpr int kReferenceLowToggle[kIntervals] = {0, 2, 0, 5};
constexpr bool kReferenceOverrides[kIntervals] = {false, true, true, false};
// The reference partition's words of its first four interval records
constexpr uint16_t kReferenceTpWords[kIntervals] = {0x0000, 0x3FDB, 0xF024, 0x3FDB};
constexpr int kXSourcesPerInterval = 3;
constexpr int kOverrideEntries = 24;
constexpr int kExtraMasked = 4;

// Control points in groups 2 and 4 and an observe point in group 9, each on
// a net of flops spread over both domains
void add_test_points(PartitionConfig& part) {
  auto net = [&](int inputs, int first_chain, ChainPosition target) {
    PartitionNet declared;
    for (int n = 0; n < inputs; ++n)
      declared.inputs.push_back(
          {(first_chain + 37 * n) % kNumChains, (5 * n + first_chain) % part.length});
    declared.target = target;
    part.nets.push_back(declared);
    return int(part.nets.size()) - 1;
  };
  part.control_points.push_back({2, net(6, 11, {40, 120}), 4, {300, 17}});
  part.control_points.push_back({4, net(5, 290, {420, 66}), 5, {-1, 0}});
  part.observe_points.push_back({9, net(7, 150, {-1, 0}), {77, 150}});
}

RunSpec campaign_spec(bool partition_fault) {
  std::mt19937_64 rng(kRunSeed);
  RunSpec spec = basic_spec(kLength, kIntervals, kPatterns, kRunSeed);
  spec.cfg.retry_limit = 1;
  spec.cfg.stop_on_fail = true;
  spec.wdog_qch = kWdogQch;
  spec.wdog_otp = kWdogOtp;
  spec.wdog_reset = kWdogReset;
  spec.wdog_progress = kWdogProgress;
  add_test_points(spec.part);

  // X sources live inside one interval's captures each, clear of its first
  // and last, so that a retry's shift by one capture stays inside too
  for (int i = 0; i < kIntervals; ++i)
    for (int n = 0; n < kXSourcesPerInterval; ++n)
      spec.part.xs.push_back(XSource{int(rng() % kNumChains), int(rng() % kLength),
                                     i * kPatterns + 1, i * kPatterns + kPatterns - 2});
  spec.records.resize(kIntervals);
  for (int i = 0; i < kIntervals; ++i) {
    IntervalRecord& record = spec.records[size_t(i)];
    record.index = i;
    record.cap = kReferenceCaptures[i];
    record.low_toggle = kReferenceLowToggle[i];
    record.tp_word = kReferenceTpWords[i];
    record.seed = rng() | 1;
  }

  // Each mask also covers the next interval's X chains, which a retry of
  // the interval unloads
  std::vector<Bits512> x = x_masks(spec.cfg, spec.records, spec.part);
  for (int i = 0; i < kIntervals; ++i) {
    IntervalRecord& record = spec.records[size_t(i)];
    record.mask = x[size_t(i)];
    if (i + 1 < kIntervals)
      for (int n = 0; n < kChainWords; ++n) record.mask[size_t(n)] |= x[size_t(i + 1)][size_t(n)];
    for (int n = 0; n < kExtraMasked; ++n) set_bit(record.mask, int(rng() % kNumChains), true);

    // Overrides mask more chains of a pattern and keep the base word's
    if (kReferenceOverrides[i]) {
      record.overrides = random_override_table(kOverrideEntries, kPatterns - 1, rng);
      for (OverrideEntry& entry : record.overrides) entry.mask |= record.mask[size_t(entry.group)];
    }
  }
  place_tables(spec.records);
  good_signatures(spec.cfg, spec.records, spec.part);
  if (!partition_fault) return spec;

  // A stuck chain flop on an unmasked chain that the model sees as a fail
  for (int attempt = 0; attempt < 256; ++attempt) {
    Fault fault{Fault::Kind(rng() % 2), int(rng() % kNumChains), int(rng() % kLength), 0,
                1 << 30};
    if (bit_of(spec.records[0].mask, fault.chain)) continue;
    spec.faults = {fault};
    if (predict(spec.cfg, spec.records, faulty(spec)).result == kResultFail) break;
  }
  return spec;
}

// Outcome of one run, as the block reports it
struct Outcome {
  const char* kind;
  const char* ending = "none";
  Log log;
  uint64_t cycles;
  int errors;
  bool clamp = false;
  bool handoff = false;
  uint64_t hold = 0;
  long long rh_req_at = -1;
  long long handoff_gap = -1;  // detection to rh_req, -1 without a detection
  std::string missing;
};

// Detection is the first cycle of the guard's exit order (a BIST fault or an
// abort) or of its stop after a final fail. Both are read through VPI and
// are absent from the guard's own netlist, where nothing is checked. A
// handoff already requested by then counts as in time. A run that never
// clamped the partition has no handoff to make.
class DetectionWatch {
 public:
  explicit DetectionWatch(Harness& h)
      : h_(h),
        rises_(h.rh_req_rise_count),
        clamps_(h.clamp_rise_count),
        last_step_((long long)h.cycle()) {
    exit_order_ = handle("top.uvl_top.u_guard.u_log.log_exit_run_q");
    stop_order_ = handle("top.uvl_top.u_guard.u_log.log_stop_q");
  }

  // Both flags stay high once set. Cycles between two steps (the APB reads
  // of the poll) are not seen, so a flag first seen now is taken as set just
  // after the previous step, which can only lengthen the distance.
  void step() {
    if (detected_ < 0 && (high(exit_order_) || high(stop_order_))) detected_ = last_step_ + 1;
    last_step_ = (long long)h_.cycle();
    if (released_ < 0 && h_.handoff_done && !h_.clamp_en() && !h_.rh_req())
      released_ = (long long)h_.cycle();
    if (detected_ >= 0 && gap_ < 0 && h_.rh_req_rise_count != rises_) {
      long long rise = (long long)h_.rh_req_rise_cycle;
      gap_ = rise > detected_ ? rise - detected_ : 0;
    }
  }

  void ticks(int count) {
    for (int n = 0; n < count; ++n) {
      h_.tick();
      step();
    }
  }

  bool detected() const { return detected_ >= 0; }
  bool clamped() const { return h_.clamp_rise_count != clamps_; }
  long long gap() const { return gap_; }
  long long released() const { return released_; }

 private:
  static vpiHandle handle(std::string path) { return vpi_handle_by_name(path.data(), nullptr); }

  static bool high(vpiHandle signal) {
    if (!signal) return false;
    s_vpi_value value;
    value.format = vpiIntVal;
    vpi_get_value(signal, &value);
    return value.value.integer & 1;
  }

  Harness& h_;
  uint64_t rises_;
  uint64_t clamps_;
  long long last_step_;
  vpiHandle exit_order_ = nullptr;
  vpiHandle stop_order_ = nullptr;
  long long detected_ = -1;
  long long gap_ = -1;
  long long released_ = -1;
};

// The safe state must outlast every wait of the exit. A state held longer
// than the run's four watchdogs together is no exit that is still waiting.
constexpr uint64_t kSafeHoldCycles = 16384;
static_assert(kSafeHoldCycles > kWdogQch + kWdogOtp + kWdogReset + kWdogProgress,
              "the hold must outlast the exit's waits");
constexpr int kResetCycles = 16;
constexpr uint32_t kAbortCauses = kCauseAbort | kCauseDeny | kCauseDroop | kCauseAbortQuiesce;
constexpr uint32_t kKnownCauses = (kCauseRunRecord << 1) - 1;

void need(std::string& missing, bool condition, const char* name) {
  if (condition) return;
  if (!missing.empty()) missing += ',';
  missing += name;
}

std::string join(const std::string& first, const std::string& second) {
  return first.empty() || second.empty() ? first + second : first + ',' + second;
}

std::string safe_state_ports(Harness& h) {
  std::string missing;
  need(missing, h.clamp_en(), "clamp_en");
  need(missing, h.q_reqn() == 0, "q_reqn");
  need(missing, !h.scan_en(), "scan_en");
  need(missing, h.rh_req(), "rh_req");
  need(missing, h.safe_err_p() && !h.safe_err_n(), "error_pair");
  return missing;
}

std::string safe_state_pulses(Harness& h, uint64_t pulse_a, uint64_t pulse_b) {
  std::string missing;
  need(missing, h.last_pulse_a_cycle == pulse_a, "part_clk_a");
  need(missing, h.last_pulse_b_cycle == pulse_b, "part_clk_b");
  return missing;
}

// Error set, a BIST fault logged and no abort. The self-check's safe state
// ends the run with cause 14 and RESULT at BIST fault. Without an rh_ack
// rise the exit may also stop in the safe state with cause 6 and, since it
// never ends, RESULT at running.
std::string safe_state_log(const Log& log, bool started, bool acknowledged) {
  std::string missing;
  uint32_t result = result_code(log.result);
  bool forced = (log.cause & kCauseCountMismatch) && result == kResultBistFault;
  bool stalled = started && !acknowledged && (log.cause & kCauseResetTimeout) &&
                 result == kResultRunning;
  need(missing, (log.result >> 4) & 1, "RESULT.ERROR");
  need(missing, log.status & kStatusError, "STATUS.ERROR");
  need(missing, forced || stalled, "RESULT_CAUSE");
  need(missing, !(log.cause & (kAbortCauses | ~kKnownCauses)), "CAUSE.other");
  // The run lock holds in the safe state until rst_n, also after a refused START
  RegisterModel regs;
  regs.set_phase(RunPhase::kSafeState);
  need(missing, bool(log.status & kStatusRunActive) == regs.run_lock(), "STATUS.RUN_ACTIVE");
  if (started) need(missing, log.status & kStatusIsolated, "STATUS.ISOLATED");
  return missing;
}

std::string reset_outputs(Harness& h) {
  std::string missing;
  need(missing, !h.clamp_en(), "reset.clamp_en");
  need(missing, h.q_reqn() == (1u << kNumQPorts) - 1, "reset.q_reqn");
  need(missing, !h.scan_en(), "reset.scan_en");
  need(missing, !h.rh_req(), "reset.rh_req");
  need(missing, !h.otp_req(), "reset.otp_req");
  need(missing, !h.apb_pready(), "reset.apb_pready");
  need(missing, !h.safe_err_p() && h.safe_err_n(), "reset.error_pair");
  return missing;
}

std::string reset_clocks(Harness& h) {
  std::string missing;
  need(missing, h.last_pulse_a_cycle == h.cycle(), "reset.part_clk_a");
  need(missing, h.cycle() - h.last_pulse_b_cycle <= 1, "reset.part_clk_b");
  return missing;
}

// rst_n with the partition reset beside it. The outputs are checked as the
// reset asserts, at every edge of it and at the first edge after it, before
// the synchronizer lets the controller run.
std::string reset_from_safe_state(Harness& h) {
  h.set_rst_n(false);
  std::string missing = reset_outputs(h);
  for (int n = 0; n < kResetCycles && missing.empty(); ++n) {
    h.tick();
    missing = join(reset_outputs(h), reset_clocks(h));
  }

  // The reset controller and the ports follow rh_req and q_reqn
  need(missing, !h.resetctl.ack && !h.resetctl.partition_reset, "reset.rh_ack");
  bool awake = true;
  for (const QPortModel& port : h.qport) awake = awake && port.acceptn && !port.deny;
  need(missing, awake, "reset.q_acceptn");
  h.set_rst_n(true);
  h.tick();
  if (missing.empty()) missing = join(reset_outputs(h), reset_clocks(h));
  return missing;
}

// Everything that a stalled run could still change: the ports, the log and,
// while the partition is clamped, its clocks (outside test mode they pulse on
// every edge)
std::string activity(Harness& h, uint32_t status, uint32_t result, uint32_t cause) {
  std::ostringstream key;
  key << h.clamp_en() << h.scan_en() << h.rh_req() << h.resetctl.ack << h.safe_err_p()
      << h.safe_err_n() << h.otp_req() << ' ' << unsigned(h.q_reqn()) << ' ' << status << ' '
      << result << ' ' << cause << ' ' << h.shifts_this_run;
  if (h.clamp_en()) key << ' ' << h.last_pulse_a_cycle << ' ' << h.last_pulse_b_cycle;
  return key.str();
}

// What keeps the log from showing the run's end
std::string unended(uint32_t status, uint32_t result) {
  std::string missing;
  need(missing, result_code(result) != kResultRunning, "RESULT.running");
  need(missing, !(status & kStatusRunActive), "STATUS.RUN_ACTIVE");
  return missing;
}

// Class of a run whose exit has ended, from RESULT and the error pair
const char* exit_class(uint32_t code, bool error_pair, int expected_result) {
  bool guard = expected_result == kResultFail;
  if (code == kResultRunning) return "stuck-running";
  if (code == kResultBistFault || code == kResultAborted) return "self-check";
  if (code == kResultFail || code == kResultIntermittent)
    return guard ? "fail-reported" : "mismatch";
  if (error_pair) return "self-check";
  if (code == uint32_t(expected_result)) return guard ? "fail-reported" : "passed";
  if (code == kResultPass || code == kResultComplete) return "wrong-pass";
  if (code == kResultNone) return "empty-log";

  // Software takes every other code for a broken log, which is a BIST fault
  return "self-check";
}

Outcome run_one(const TestContext& t, const RunSpec& spec, int expected_result, bool no_ack) {
  Harness h(t.argc, t.argv, kRunSeed, faulty(spec));
  h.strict_timing = false;
  if (no_ack) h.resetctl.mode = ResetMode::NEVER_ACK;
  load_image(h, spec);
  h.power_on_reset();

  // Partition-side protocol checks become notes, the safety invariants stay
  h.mark_upset();
  configure(h, spec);
  h.begin_run();
  bool started = h.write(kRegCtrl, kCtrlStart);
  if (!started) h.error("START refused");
  uint64_t start_cycle = h.cycle();

  // Every ending but the safe state returns through here, with the log read
  // at its end
  DetectionWatch watch(h);
  auto finish = [&](const char* kind, const char* ending, uint64_t end_cycle,
                    const std::string& missing) {
    Outcome outcome{kind, ending, read_log(h), end_cycle - start_cycle, 0, h.clamp_en(),
                    h.handoff_done};
    outcome.missing = missing;
    outcome.errors = h.errors();
    outcome.handoff_gap = watch.gap();
    if (h.rh_req_rise_count) outcome.rh_req_at = (long long)(h.rh_req_rise_cycle - start_cycle);
    return outcome;
  };

  // Poll until the exit has ended, the safe state is decided, or the run is
  // seen to stall or to outlast any legal run
  std::string last_activity;
  uint64_t quiet_since = h.cycle();
  while (h.cycle() - start_cycle < kWatchdogCycles) {
    watch.ticks(kPollCycles);
    uint32_t status = h.read(kRegStatus);
    uint32_t result = h.read(kRegResult);
    uint32_t cause = h.read(kRegCause);
    bool log_ended = !(status & kStatusRunActive) && result_code(result) != kResultRunning;
    bool shifted = h.shifts_this_run > 0;
    bool released = !h.clamp_en() && !h.scan_en() && !h.rh_req();

    // A run that shifted ends with the handoff and the release. RESULT then
    // has its bound to leave running.
    if (shifted && released && h.handoff_done) {
      uint64_t end_cycle = watch.released() >= 0 ? uint64_t(watch.released()) : h.cycle();
      while (!log_ended && h.cycle() - end_cycle < kSettleCycles) {
        watch.ticks(1);
        status = h.read(kRegStatus);
        result = h.read(kRegResult);
        log_ended = !(status & kStatusRunActive) && result_code(result) != kResultRunning;
      }
      h.ticks(16);
      status = h.read(kRegStatus);
      Outcome outcome = finish("", "exit", end_cycle, unended(status, h.read(kRegResult)));
      bool error_pair = h.safe_err_p() && !h.safe_err_n();
      outcome.kind = exit_class(result_code(outcome.log.result), error_pair, expected_result);

      // A detection that ends in the exit must reach rh_req within the bound
      bool detected =
          !std::strcmp(outcome.kind, "self-check") || !std::strcmp(outcome.kind, "mismatch");
      if (detected && watch.detected() && watch.clamped() &&
          (watch.gap() < 0 || uint64_t(watch.gap()) > kHandoffBound)) {
        outcome.kind = "late-rh-req";
        outcome.missing = "rh_req";
      }
      return outcome;
    }

    // The clamp may drop only after the handoff
    if (shifted && !h.clamp_en() && !h.handoff_done)
      return finish("released-early", "none", h.cycle(), "handoff");

    // A run that never shifted has no handoff to make (the exit before every
    // port has accepted), so it ends with the log
    if (!shifted && released && log_ended) {
      h.ticks(16);
      Outcome outcome = finish("", "exit", h.cycle() - 16, "");
      bool error_pair = h.safe_err_p() && !h.safe_err_n();
      outcome.kind = exit_class(result_code(outcome.log.result), error_pair, expected_result);
      return outcome;
    }

    std::string missing = safe_state_ports(h);
    if (missing.empty()) {
      uint64_t entry_cycle = h.cycle();
      uint64_t pulse_a = h.last_pulse_a_cycle, pulse_b = h.last_pulse_b_cycle;
      while (missing.empty() && h.cycle() - entry_cycle < kSafeHoldCycles) {
        watch.ticks(1);
        missing = join(safe_state_ports(h), safe_state_pulses(h, pulse_a, pulse_b));
      }

      // The log is read in the safe state, which must still hold afterwards
      if (missing.empty()) {
        Log log = read_log(h);
        missing = safe_state_log(log, started, !no_ack);

        // LOG_CLEAR leaves the result, causes and error in place until rst_n
        h.write(kRegCtrl, kCtrlLogClear);
        need(missing, h.read(kRegResult) == log.result, "LOG_CLEAR.RESULT");
        need(missing, h.read(kRegCause) == log.cause, "LOG_CLEAR.CAUSE");
        need(missing, h.read(kRegStatus) & kStatusError, "LOG_CLEAR.STATUS.ERROR");
        std::string after = join(safe_state_ports(h), safe_state_pulses(h, pulse_a, pulse_b));
        if (missing.empty()) missing = after;
        if (missing.empty()) missing = reset_from_safe_state(h);
        Outcome outcome{missing.empty() ? "self-check" : "bad-safe-state", "safe-state", log,
                        entry_cycle - start_cycle, h.errors(), true, h.handoff_done};
        outcome.hold = kSafeHoldCycles;
        outcome.missing = missing;
        outcome.handoff_gap = watch.gap();
        if (h.rh_req_rise_count) outcome.rh_req_at = (long long)(h.rh_req_rise_cycle - start_cycle);
        return outcome;
      }
      last_activity.clear();
      continue;
    }

    // Nothing has changed for longer than the run's four watchdogs together,
    // so no watchdog of the block is left to act. Clamped with rh_req high it
    // is a safe state that misses a property, and unclamped with the log at
    // running a log that never shows the end. Anything else is a hang.
    std::string now = activity(h, status, result, cause);
    if (now != last_activity) {
      last_activity = now;
      quiet_since = h.cycle();
    } else if (h.cycle() - quiet_since >= kSafeHoldCycles) {
      if (h.clamp_en() && h.rh_req()) return finish("bad-safe-state", "none", quiet_since, missing);
      if (!h.clamp_en() && !log_ended)
        return finish("stuck-running", "none", quiet_since, unended(status, result));
      return finish("did-not-end-hang", "none", quiet_since, missing);
    }
  }
  return finish("did-not-end-overrun", "none", h.cycle(), "end");
}

// Pass, intermittent and complete are the codes that read as a good run
bool pass_code(uint32_t result) {
  uint32_t code = result_code(result);
  return code == kResultPass || code == kResultIntermittent || code == kResultComplete;
}

void print_outcome(const SiteFault& fault, const Outcome& outcome) {
  std::printf(
      "selffault %ld %d %d %s ending %s result %u pass_code %d cause 0x%06x error %u "
      "class 0x%08x%08x status 0x%05x cycles %llu hold %llu rh_req_at %lld rh_gap %lld clamp %d "
      "handoff %d harness_errors %d missing %s\n",
      fault.index, fault.site, fault.value, outcome.kind, outcome.ending,
      result_code(outcome.log.result), int(pass_code(outcome.log.result)), outcome.log.cause,
      (outcome.log.status >> 16) & 1, outcome.log.class_hi, outcome.log.class_lo,
      outcome.log.status & 0x3FFFF, (unsigned long long)outcome.cycles,
      (unsigned long long)outcome.hold, outcome.rh_req_at, outcome.handoff_gap, int(outcome.clamp),
      int(outcome.handoff), outcome.errors,
      outcome.missing.empty() ? "-" : outcome.missing.c_str());
  std::fflush(stdout);
}

// +selffault_guard runs with a partition fault, so the right answer is fail
int test_selffault(const TestContext& t) {
  std::vector<SiteFault> faults;
  if (!read_faults(t, faults)) {
    std::printf("no faults: give +selffault_fault=SITE:VALUE or +selffault_list=FILE\n");
    return 1;
  }
  bool guard = argument(t, "+selffault_guard") != nullptr;
  RunSpec spec = campaign_spec(guard);
  int expected = predict(spec.cfg, spec.records, faulty(spec)).result;
  if (expected != (guard ? kResultFail : kResultPass)) {
    std::printf("the model predicts result %d for the campaign run\n", expected);
    return 1;
  }

  // The fault-free netlist must give the model's answer before its faults count
  int errors = 0;
  selected_site = -1;
  Outcome clean = run_one(t, spec, expected, false);
  print_outcome(SiteFault{-1, -1, 0, false}, clean);
  if (std::strcmp(clean.kind, guard ? "fail-reported" : "passed") || clean.errors) {
    std::printf("ERROR: the fault-free netlist ends as %s with %d harness errors\n", clean.kind,
                clean.errors);
    return 1;
  }
  for (const SiteFault& fault : faults) {
    selected_site = fault.site;
    selected_value = fault.value;
    try {
      print_outcome(fault, run_one(t, spec, expected, fault.no_ack));
    } catch (const std::exception& failure) {
      std::printf("selffault %ld %d %d no-result-exception %s\n", fault.index, fault.site,
                  fault.value, failure.what());
    }
  }
  selected_site = -1;
  return errors;
}

// The reference run on the RTL against the model, without and with the
// guard campaign's partition fault
int test_selffault_reference(const TestContext& t) {
  int errors = 0;
  for (bool partition_fault : {false, true}) {
    RunSpec spec = campaign_spec(partition_fault);
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    h.strict_timing = false;
    RunPrediction p = run_and_check(h, spec);
    expect_eq(h, "model result", uint64_t(p.result),
              uint64_t(partition_fault ? kResultFail : kResultPass));
    expect_eq(h, "X reached the MISR in the model", p.x_reached_misr, 0);
    errors += h.errors();
  }
  return errors;
}

const bool registered = register_tests({
    {"selffault", test_selffault},
    {"selffault_reference", test_selffault_reference},
});

}  // namespace

}  // namespace uvl
