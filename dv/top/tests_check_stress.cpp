// Legal runs that must raise none of causes 13, 14 and 15
#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vuvl_top.h"
#include "tester.h"
#include "tests.h"

namespace uvl {

namespace {

constexpr uint32_t kCheckCauses = kCauseMisrParity | kCauseCountMismatch | kCauseConfigCopy;

std::vector<CaptureCfg> every_capture_setting() {
  std::vector<CaptureCfg> settings;
  for (int a = 1; a <= 4; ++a)
    for (int b = 1; b <= 4; ++b)
      for (int order = 0; order < 2; ++order)
        for (int stagger = 0; stagger <= 6; ++stagger)
          settings.push_back(CaptureCfg{a, b, bool(order), stagger});
  return settings;
}

std::string capture_text(const CaptureCfg& cap) {
  char text[64];
  std::snprintf(text, sizeof text, "A %d B %d b_first %d stagger %d", cap.pulses_a, cap.pulses_b,
                int(cap.b_first), cap.stagger);
  return text;
}

uint32_t capture_register(const CaptureCfg& cap) {
  return uint32_t(cap.pulses_a - 1) | uint32_t(cap.pulses_b - 1) << 2 | uint32_t(cap.b_first) << 4 |
         uint32_t(cap.stagger) << 5;
}

// A BIST fault or one of the three causes is the false alarm we look for
void expect_no_check_alarm(Harness& h, const Log& log) {
  if (result_code(log.result) == kResultBistFault) h.error("legal run ended as a BIST fault");
  if (log.cause & kCheckCauses) {
    char text[120];
    std::snprintf(text, sizeof text, "legal run logged CAUSE 0x%05x, with bit 13, 14 or 15",
                  log.cause);
    h.error(text);
  }
}

// The compare latency is the block's own, so a retry may start after or
// before the boundary window's capture, and both predictions are kept
struct Predictions {
  RunPrediction after, before;
};

Predictions predict_both(const RunSpec& spec) {
  Predictions p;
  RunConfig cfg = spec.cfg;
  cfg.retry_after_boundary_capture = true;
  p.after = predict(cfg, spec.records, faulty(spec));
  cfg.retry_after_boundary_capture = false;
  p.before = predict(cfg, spec.records, faulty(spec));
  return p;
}

bool log_is(const Log& log, const RunPrediction& p) {
  bool error = p.result != kResultPass && p.result != kResultComplete;
  return result_code(log.result) == uint32_t(p.result) && result_error(log.result) == error &&
         log.cause == p.cause && log.class_lo == p.class_lo && log.class_hi == p.class_hi &&
         log.retries == p.retries_reg && log.sig_lo == uint32_t(p.last_signature) &&
         log.sig_hi == uint32_t(p.last_signature >> 32);
}

const RunPrediction& expect_either(Harness& h, const Log& log, const Predictions& p) {
  expect_no_check_alarm(h, log);
  if (!log_is(log, p.after) && log_is(log, p.before)) {
    expect_prediction(h, log, p.before);
    return p.before;
  }
  expect_prediction(h, log, p.after);
  return p.after;
}

// Ring state at the start of every pattern of the run, so that a recorded
// window can be named by the pattern its shift 0 loads
struct PatternId {
  int interval = -1, pattern = -1;
};

std::map<Bits512, PatternId> pattern_starts(const RunSpec& spec) {
  std::map<Bits512, PatternId> starts;
  for (int i = 0; i <= spec.cfg.interval_last; ++i) {
    uint64_t ring = spec.records[size_t(i)].seed;
    for (int p = 0; p <= spec.cfg.pattern_last; ++p) {
      starts[phase_shift(ring)] = PatternId{i, p};
      for (int k = 0; k < spec.cfg.shift_len; ++k) ring = ring_step(ring);
    }
  }
  return starts;
}

bool same_train(const std::vector<CapturePulse>& seen, const std::vector<CapturePulse>& expected) {
  if (seen.size() != expected.size()) return false;
  for (size_t n = 0; n < seen.size(); ++n)
    if (seen[n].offset != expected[n].offset || seen[n].pulse_a != expected[n].pulse_a ||
        seen[n].pulse_b != expected[n].pulse_b)
      return false;
  return true;
}

// Every complete window of a BIST run, retries and re-runs included: the
// pattern it loads, its held groups, and its capture train against the
// setting of that pattern's own interval. The harness joins a window that a
// retry cuts short to the retry's first window, and a droop pause stretches
// a window, so windows whose shifts are not one slot apart are left out.
// With every_pattern set, each pattern of an interval that the model ran
// must be named at least once.
void expect_windows(Harness& h, const RunSpec& spec, const RunPrediction& p, bool every_pattern) {
  const int length = spec.cfg.shift_len;
  std::map<Bits512, PatternId> starts = pattern_starts(spec);
  std::map<uint64_t, const CaptureWindow*> captures;
  for (const CaptureWindow& window : h.windows) captures[window.last_shift_cycle] = &window;
  std::set<std::pair<int, int>> named;
  int wrong = 0, left_out = 0;
  // A flush window loads nothing that the specification fixes. It follows
  // the last pattern of the run, after the first attempt of the last
  // interval and after each retry and re-run of it.
  bool flush_may_follow = true;
  for (size_t w = 0; w < h.shift_windows.size() && wrong < 5; ++w) {
    const ShiftWindow& window = h.shift_windows[w];
    const bool after_last = flush_may_follow;
    flush_may_follow = true;
    if (window.shifts != length || window.inputs.empty()) continue;
    if (window.last_shift_cycle - window.first_shift_cycle != 4 * uint64_t(length - 1)) {
      ++left_out;
      continue;
    }
    auto found = starts.find(window.inputs[0]);
    if (found == starts.end()) {
      if (!after_last) {
        h.error("window " + std::to_string(w) + " loads no pattern of the run");
        ++wrong;
      }
      continue;
    }
    const PatternId id = found->second;
    flush_may_follow = id.interval == spec.cfg.interval_last && id.pattern == spec.cfg.pattern_last;
    named.insert({id.interval, id.pattern});
    const IntervalRecord& record = spec.records[size_t(id.interval)];
    const std::string where = "window " + std::to_string(w) + " (interval " +
                              std::to_string(id.interval) + " pattern " +
                              std::to_string(id.pattern) + ")";
    if (length >= 2) {
      uint8_t held = held_groups(id.interval, id.pattern, record.low_toggle);
      if (window.constant_groups() != held) {
        h.error(where + ": constant groups 0x" + std::to_string(window.constant_groups()) +
                ", expected held groups 0x" + std::to_string(held));
        ++wrong;
      }
    }
    auto capture = captures.find(window.last_shift_cycle);
    if (capture != captures.end() &&
        !same_train(capture->second->pulses, capture_schedule(record.cap, kScanEnK))) {
      h.error(where + ": capture train differs from " + capture_text(record.cap));
      ++wrong;
    }
  }
  if (left_out) std::printf("%d windows left out of the window checks\n", left_out);
  if (!every_pattern) return;
  for (int i = 0; i <= spec.cfg.interval_last; ++i) {
    if (p.interval_class[size_t(i)] == kResultNone) continue;
    for (int pattern = 0; pattern <= spec.cfg.pattern_last; ++pattern)
      if (!named.count({i, pattern}))
        h.error("no checked window loads pattern " + std::to_string(pattern) + " of interval " +
                std::to_string(i));
  }
}

// Stuck-at fault on a chain that no record masks, found by the model
bool pick_fault(RunSpec& spec, std::mt19937_64& rng, int first_capture, int last_capture,
                int expected_result) {
  for (int attempt = 0; attempt < 400; ++attempt) {
    Fault fault{Fault::Kind(rng() % 2), int(rng() % kNumChains),
                int(rng() % uint64_t(spec.cfg.shift_len)), first_capture, last_capture};
    bool masked = false;
    for (auto& record : spec.records) masked = masked || bit_of(record.mask, fault.chain);
    if (masked) continue;
    spec.faults = {fault};
    Predictions p = predict_both(spec);
    if (p.after.result == expected_result && p.before.result == expected_result) return true;
  }
  spec.faults.clear();
  return false;
}

int setup_error(const std::string& what) {
  std::printf("ERROR test setup: %s\n", what.c_str());
  return 1;
}

void print_records(const RunSpec& spec) {
  std::printf("L %d I %d P %d retry %d stop_on_fail %d diag %d\n", spec.cfg.shift_len,
              spec.cfg.interval_last + 1, spec.cfg.pattern_last + 1, spec.cfg.retry_limit,
              int(spec.cfg.stop_on_fail), int(spec.cfg.diag_en));
  for (const IntervalRecord& record : spec.records)
    std::printf("  record %d: %s low toggle %d overrides %zu diag 0x%x\n", record.index,
                capture_text(record.cap).c_str(), record.low_toggle, record.overrides.size(),
                record.diag_addr);
  for (const Fault& fault : spec.faults)
    std::printf("  fault kind %d chain %d flop %d captures %d..%d\n", int(fault.kind), fault.chain,
                fault.flop, fault.first_capture, fault.last_capture);
}

// A complete BIST run on a harness that is already powered, checked against
// both predictions, with every window named
const RunPrediction& run_bist(Harness& h, RunSpec& spec, const Predictions& p) {
  h.record_shift_windows = true;
  load_image(h, spec);
  configure(h, spec);
  start(h);
  h.wait_run_end(400000);
  h.ticks(16);
  Log log = read_log(h);
  const RunPrediction& seen = expect_either(h, log, p);
  expect_idle_outputs(h);
  if (!h.handoff_done && h.rh_req_rise_count) h.error("reset handoff did not complete");
  expect_windows(h, spec, seen, true);
  return seen;
}

// Manufacturing runs with the tester attached

struct MfgRunSpec {
  RunConfig cfg;
  PartitionConfig part;
  MfgConfig mfg;
  MfgSolution solution;
  uint32_t mode_register = 1;
  int patterns() const { return (cfg.interval_last + 1) * (cfg.pattern_last + 1); }
};

MfgRunSpec mfg_spec(const PartitionConfig& part, int intervals, int patterns, uint64_t seed) {
  MfgRunSpec spec;
  spec.cfg.mode = 1;
  spec.cfg.shift_len = part.length;
  spec.cfg.interval_last = intervals - 1;
  spec.cfg.pattern_last = patterns - 1;
  spec.cfg.x_seed = seed;
  spec.part = part;
  return spec;
}

void mfg_streams(MfgRunSpec& spec, std::mt19937_64& rng, int care_bits) {
  std::vector<TestCube> cubes(size_t(spec.patterns()));
  for (auto& cube : cubes) cube = random_cube(spec.cfg.shift_len, care_bits, rng);
  spec.solution = solve_compressed(spec.cfg, cubes, rng());
}

// Masks for the X chains: a pattern with few X chains gets overrides, the
// rest goes into the base, with a lower-numbered entry that opens the chain
// and a higher-numbered one for the same group that masks it again. Returns
// the overrides that carry an X.
int mfg_masks(MfgRunSpec& spec, std::mt19937_64& rng, int open_base_chains) {
  spec.mfg = MfgConfig{};
  for (int n = 0; n < open_base_chains; ++n) set_bit(spec.mfg.mask, int(rng() % kNumChains), true);
  auto free_run = predict_manufacturing(spec.cfg, spec.mfg, spec.part, spec.solution.tester_si);
  std::vector<MfgOverride> covering;
  Bits512 base_x{};
  for (int u = 0; u < spec.patterns(); ++u) {
    const Bits512& chains = free_run.x_chains[size_t(u)];
    for (int g = 0; g < kChainGroups; ++g) {
      if (!chains[size_t(g)]) continue;
      if (covering.size() + 2 <= size_t(kMfgOverrides) - 2 && rng() % 4) {
        uint64_t word = spec.mfg.mask[size_t(g)] | chains[size_t(g)];
        covering.push_back(MfgOverride{u, g, word & ~chains[size_t(g)]});
        covering.push_back(MfgOverride{u, g, word});
      } else {
        base_x[size_t(g)] |= chains[size_t(g)];
      }
    }
  }
  for (int g = 0; g < kChainWords; ++g) spec.mfg.mask[size_t(g)] |= base_x[size_t(g)];
  for (auto& entry : covering) entry.mask |= spec.mfg.mask[size_t(entry.group)];
  // Overrides on X-free patterns, which only open or close plain chains
  while (covering.size() < size_t(kMfgOverrides) && spec.patterns() > 0) {
    int u = int(rng() % uint64_t(spec.patterns()));
    int g = int(rng() % kChainGroups);
    if (free_run.x_chains[size_t(u)][size_t(g)]) continue;
    covering.insert(covering.begin(), MfgOverride{u, g, rng()});
  }
  spec.mfg.overrides = covering;
  int carrying = 0;
  for (auto& entry : covering)
    carrying += free_run.x_chains[size_t(entry.pattern)][size_t(entry.group)] != 0;
  return carrying;
}

void mfg_configure(Harness& h, const MfgRunSpec& spec) {
  if (!h.write(kRegMode, spec.mode_register)) h.error("MODE write refused");
  if (!h.write(kRegRun, run_register(spec.cfg))) h.error("RUN write refused");
  if (!h.write(kRegCapture, capture_register(spec.cfg.mfg_capture)))
    h.error("CAPTURE write refused");
  for (const auto& write : mfg_register_writes(spec.mfg))
    if (!h.write(write.first, write.second)) h.error("MFG register write refused");
}

struct MfgResult {
  ManufacturingPrediction prediction;
  int x_bits_skipped = 0;
  int strobed = 0;
};

// A complete manufacturing run, tester outputs and capture windows checked
MfgResult run_mfg(Harness& h, const MfgRunSpec& spec) {
  MfgResult result;
  result.prediction = predict_manufacturing(spec.cfg, spec.mfg, spec.part, spec.solution.tester_si);
  Tester tester(result.prediction, spec.solution.tester_si);
  h.tester = [&tester](uint64_t cycle, uint8_t so) { return tester.edge(cycle, so); };
  h.allowed_captures.clear();
  mfg_configure(h, spec);
  h.begin_run();
  if (!h.write(kRegCtrl, kCtrlStart)) h.error("START refused");
  const uint64_t deadline = h.cycle() + 4 * result.prediction.tester_so.size() + 20000;
  while (h.cycle() < deadline && !(h.rh_req_rise_count && h.handoff_done &&
                                   (tester.finished() || h.cycle() > h.rh_req_rise_cycle + 2000)))
    h.tick();
  if (h.cycle() >= deadline) h.error("manufacturing run did not reach its handoff");
  if (!tester.finished())
    h.error("tester strobed " + std::to_string(tester.strobed()) + " slots only");
  h.wait_run_end(100000);
  h.ticks(16);
  h.tester = nullptr;
  if (!tester.aligned()) h.error("tester never saw the sync word");
  if (!tester.mismatches().empty()) h.error("tester_so mismatches\n" + tester.report());
  if (tester.off_grid_changes()) h.error("tester_so changes off the slot grid");
  if (tester.stray_edges()) h.error("tester_so not 0 before the sync");
  result.x_bits_skipped = tester.x_bits_skipped();
  result.strobed = tester.strobed();

  Log log = read_log(h);
  expect_no_check_alarm(h, log);
  expect_eq(h, "RESULT", result_code(log.result), kResultComplete);
  expect_eq(h, "RESULT.ERROR", (log.result >> 4) & 1, 0);
  expect_eq(h, "CAUSE", log.cause, 0);
  expect_eq(h, "SIG_LO", log.sig_lo, 0);
  expect_eq(h, "SIG_HI", log.sig_hi, 0);
  expect_eq(h, "CLASS_LO", log.class_lo, 0);
  expect_eq(h, "RETRIES", log.retries, 0);
  expect_error_pair(h, false);
  expect_idle_outputs(h);

  const auto schedule = capture_schedule(spec.cfg.mfg_capture, kScanEnK);
  const int distance = capture_distance(spec.cfg.mfg_capture, 1, kScanEnK);
  expect_eq(h, "capture windows", h.windows.size(), uint64_t(spec.patterns()));
  for (size_t w = 0; w < h.windows.size(); ++w) {
    if (!same_train(h.windows[w].pulses, schedule) || h.windows[w].next_shift_offset != distance) {
      h.error("capture window " + std::to_string(w) + " differs from the CAPTURE setting " +
              capture_text(spec.cfg.mfg_capture));
      break;
    }
  }
  return result;
}

// Capture settings

// Every legal setting as an interval's capture, 16 intervals a run in
// shuffled order, with short windows (L 1 to 3, P 1 to 3), random low-toggle
// shares and, in every other run, one intermittent interval. A final run
// gives a record STAGGER 7, which is a bad record and nothing else.
int test_check_capture_bist(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  std::vector<CaptureCfg> settings = every_capture_setting();
  std::shuffle(settings.begin(), settings.end(), rng);
  int errors = 0, retried_runs = 0;
  for (size_t first = 0; first < settings.size(); first += 16) {
    const int run = int(first / 16);
    const int intervals = int(std::min<size_t>(16, settings.size() - first));
    const int length = 1 + run % 3, patterns = 1 + (run / 3) % 3;
    RunSpec spec = basic_spec(length, intervals, patterns, t.seed + first);
    spec.records.resize(size_t(intervals));
    for (int i = 0; i < intervals; ++i) {
      spec.records[size_t(i)].index = i;
      spec.records[size_t(i)].seed = rng() | 1;
      spec.records[size_t(i)].cap = settings[first + size_t(i)];
      spec.records[size_t(i)].low_toggle = int(rng() % 8);
    }
    make_records(spec, rng, false, 2);
    if (run % 2) {
      spec.cfg.retry_limit = 1 + int(rng() % 3);
      int interval = int(rng() % uint64_t(intervals));
      pick_intermittent_fault(spec, rng, interval, interval * patterns,
                              interval * patterns + patterns - 1);
    }
    Predictions p = predict_both(spec);
    std::printf("--- run %d: L %d P %d retry limit %d, model RESULT %d\n", run, length, patterns,
                spec.cfg.retry_limit, p.after.result);
    Harness h(t.argc, t.argv, t.seed + first, faulty(spec));
    h.strict_timing = false;
    if (run % 2 && p.after.result != kResultIntermittent)
      h.error("test setup: no intermittent fault found");
    retried_runs += p.after.result == kResultIntermittent;
    h.power_on_reset();
    run_bist(h, spec, p);
    if (h.errors()) print_records(spec);
    errors += h.errors();
  }

  std::printf("--- record 1 with STAGGER 7\n");
  RunSpec bad = basic_spec(3, 3, 2, t.seed);
  make_records(bad, rng);
  bad.records[1].cap.stagger = 7;
  Harness h(t.argc, t.argv, t.seed, faulty(bad));
  load_image(h, bad);
  OtpScan scan = scan_image(h.otp.image, bad.cfg);
  expect_eq(h, "model cause of the bad record", scan.cause, kCauseBadRecordField);
  h.strict_timing = false;
  h.power_on_reset();
  configure(h, bad);
  start(h);
  expect_stopped_run(h, StopExpect{kResultBistFault, kCauseBadRecordField});
  std::printf("%d runs with an intermittent interval\n", retried_runs);
  return errors + h.errors();
}

// Every legal CAPTURE setting in manufacturing mode, two intervals of two
// patterns at L = 3, with X sources under masks and overrides and the tester
// strobing every slot. A CAPTURE write with STAGGER 7 is refused in between.
int test_check_capture_mfg(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  std::vector<CaptureCfg> settings = every_capture_setting();
  std::shuffle(settings.begin(), settings.end(), rng);
  PartitionConfig part;
  part.length = 3;
  part.logic_seed = t.seed * 613 + 11;
  for (int n = 0; n < 3; ++n) {
    int capture = int(rng() % 4);
    part.xs.push_back(XSource{int(rng() % kNumChains), int(rng() % 3), capture, capture});
  }
  Harness h(t.argc, t.argv, t.seed, part);
  h.power_on_reset();
  int failing = 0, x_overrides = 0;
  for (size_t n = 0; n < settings.size(); ++n) {
    MfgRunSpec spec = mfg_spec(part, 2, 2, t.seed);
    spec.cfg.mfg_capture = settings[n];
    mfg_streams(spec, rng, 4);
    x_overrides += mfg_masks(spec, rng, 2);
    if (n > 0 && !h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
    const int before = h.errors();
    MfgResult result = run_mfg(h, spec);
    if (result.prediction.x_reached_outputs) h.error("test setup lets an X reach tester_so");
    if (h.errors() != before) {
      std::printf("failing setting %s\n", capture_text(settings[n]).c_str());
      if (++failing >= 3) {
        h.error("sweep stopped after 3 failing settings");
        break;
      }
    }
    if (n == settings.size() / 2) {
      uint32_t kept = h.read(kRegCapture);
      if (!h.apb(true, kRegCapture, capture_register(CaptureCfg{2, 2, true, 0}) | 7u << 5).slverr)
        h.error("CAPTURE with STAGGER 7 accepted");
      expect_eq(h, "CAPTURE after the refused write", h.read(kRegCapture), kept);
    }
  }
  std::printf("%zu settings, %d overrides that cover an X\n", settings.size(), x_overrides);
  if (!x_overrides) h.error("no override covered an X");
  return h.errors();
}

// Low-toggle shares

// Every share 0 to 7 in the retried interval of a three-interval run: an
// intermittent interval for even shares, a fail for odd ones, with
// STOP_ON_FAIL for shares 1 and 5
int test_check_toggle_retry(const TestContext& t) {
  int errors = 0;
  for (int share = 0; share < 8; ++share) {
    std::mt19937_64 rng(t.seed + uint64_t(share));
    const int length = 4 + share, patterns = 3, intervals = 3;
    RunSpec spec = basic_spec(length, intervals, patterns, t.seed + uint64_t(share));
    spec.cfg.retry_limit = 1 + share % 3;
    spec.cfg.stop_on_fail = share % 4 == 1;
    spec.records.resize(size_t(intervals));
    for (int i = 0; i < intervals; ++i) {
      spec.records[size_t(i)].index = i;
      spec.records[size_t(i)].seed = rng() | 1;
      spec.records[size_t(i)].cap = random_capture(rng);
      spec.records[size_t(i)].low_toggle = i == 1 ? share : (share + 3 * i + 1) % 8;
    }
    make_records(spec, rng, false);
    bool found = false;
    if (share % 2) {
      found = pick_fault(spec, rng, patterns, 1 << 30, kResultFail);
    } else {
      pick_intermittent_fault(spec, rng, 1, patterns, 2 * patterns - 1);
      found = predict_both(spec).after.result == kResultIntermittent;
    }
    std::printf("--- share %d in interval 1\n", share);
    print_records(spec);
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    h.strict_timing = false;
    if (!found) h.error("test setup: no fault found for the retried interval");
    Predictions p = predict_both(spec);
    h.power_on_reset();
    const RunPrediction& seen = run_bist(h, spec, p);
    expect_eq(h, "retries of interval 1", seen.retries[1], share % 2 ? spec.cfg.retry_limit : 1);
    if (h.errors()) std::printf("failing case: share %d\n", share);
    errors += h.errors();
  }
  return errors;
}

// Shares 0 to 7 over eight intervals with DIAG_EN and diagnostic tables, a
// retry per interval, and a stuck-at fault from interval 2 on without
// STOP_ON_FAIL, so that the later intervals fail and are re-run, and from
// interval 5 on with it
int test_check_toggle_diag(const TestContext& t) {
  int errors = 0;
  for (int stop = 0; stop < 2; ++stop) {
    std::mt19937_64 rng(t.seed + uint64_t(stop));
    const int length = 6, patterns = 2, intervals = 8;
    RunSpec spec = basic_spec(length, intervals, patterns, t.seed + uint64_t(stop));
    spec.cfg.diag_en = true;
    spec.cfg.retry_limit = 1;
    spec.cfg.stop_on_fail = stop;
    std::vector<int> shares = {0, 1, 2, 3, 4, 5, 6, 7};
    std::shuffle(shares.begin(), shares.end(), rng);
    spec.records.resize(size_t(intervals));
    for (int i = 0; i < intervals; ++i) {
      spec.records[size_t(i)].index = i;
      spec.records[size_t(i)].seed = rng() | 1;
      spec.records[size_t(i)].cap = random_capture(rng);
      spec.records[size_t(i)].low_toggle = shares[size_t(i)];
    }
    make_records(spec, rng, false);
    good_diag_table(spec.cfg, spec.records, spec.part);
    place_tables(spec.records);
    int first_failing = stop ? 5 : 2;
    bool found = pick_fault(spec, rng, first_failing * patterns, 1 << 30, kResultFail);
    std::printf("--- STOP_ON_FAIL %d\n", stop);
    print_records(spec);
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    h.strict_timing = false;
    if (!found) h.error("test setup: no fault that fails");
    Predictions p = predict_both(spec);
    h.power_on_reset();
    const RunPrediction& seen = run_bist(h, spec, p);
    expect_diag_log(h, seen);
    std::printf("DIAG_RUN 0x%08x, %zu re-runs\n", seen.diag_run, seen.diag_rerun_windows.size());
    if (seen.diag_rerun_windows.empty()) h.error("test setup: the model runs no re-run");
    if (h.errors()) std::printf("failing case: STOP_ON_FAIL %d\n", stop);
    errors += h.errors();
  }
  return errors;
}

// Stops at every cycle of a capture train

// Runs until a write started now is taken `offset` edges from the last
// shift edge of `window`. The shift before it must be in the same window,
// so L is at least 2.
bool run_to_train(Harness& h, int length, int window, int offset) {
  const uint64_t before_last = uint64_t((window + 1) * length - 1);
  if (!h.wait_for([&] { return h.shifts_this_run >= before_last; }, 40000,
                  "the shift before the train"))
    return false;
  const uint64_t last_shift = h.last_shift_cycle + 4;
  const uint64_t target = uint64_t(int64_t(last_shift) + offset);
  return h.wait_for([&] { return h.cycle() + 2 >= target; }, 400, "the stop's setup phase");
}

// Two trains on either side of an interval boundary, with the settings of
// interval 0 and 1, and an ABORT whose write is taken at each edge from three
// before the last shift to four after the next window's first shift
void abort_sweep(Harness& h, RunSpec& spec, int& cases, int& cut, bool mfg,
                 const MfgRunSpec* mfg_run) {
  const int length = spec.cfg.shift_len, patterns = spec.cfg.pattern_last + 1;
  for (int window = patterns - 1; window <= patterns; ++window) {
    const CaptureCfg cap =
        mfg ? mfg_run->cfg.mfg_capture : spec.records[size_t(window / patterns)].cap;
    const int distance = capture_distance(cap, mfg ? 1 : 0, kScanEnK);
    for (int offset = -3; offset <= distance + 4; ++offset) {
      const int before = h.errors();
      h.power_on_reset();
      std::unique_ptr<Tester> tester;
      if (mfg) {
        auto prediction = predict_manufacturing(mfg_run->cfg, mfg_run->mfg, mfg_run->part,
                                                mfg_run->solution.tester_si);
        tester = std::make_unique<Tester>(prediction, mfg_run->solution.tester_si);
        Tester* pointer = tester.get();
        h.tester = [pointer](uint64_t cycle, uint8_t so) { return pointer->edge(cycle, so); };
        h.allowed_captures.clear();
        mfg_configure(h, *mfg_run);
        h.begin_run();
        if (!h.write(kRegCtrl, kCtrlStart)) h.error("START refused");
      } else {
        load_image(h, spec);
        configure(h, spec);
        start(h);
      }
      if (!run_to_train(h, length, window, offset)) {
        h.tester = nullptr;
        return;
      }
      h.start_apb(true, kRegCtrl, kCtrlAbort);
      h.wait_for([&] { return h.apb_done(); }, 20, "ABORT write");
      if (h.apb_last().slverr) h.error("ABORT refused");
      const uint64_t abort_cycle = h.cycle();
      if (h.wait_for([&] { return h.rh_req_rise_count > 0; }, 1000, "rh_req after ABORT") &&
          h.rh_req_rise_cycle - abort_cycle > 256)
        h.error("ABORT to rh_req over 256 cycles");
      StopExpect stop{kResultAborted, kCauseAbort};
      stop.max_cycles = 20000;
      Log log = expect_stopped_run(h, stop);
      expect_no_check_alarm(h, log);
      h.tester = nullptr;

      // The train is cut at a pulse boundary, so what ran is a prefix of it
      if (h.windows.size() > size_t(window)) {
        auto ran = h.windows[size_t(window)].pulses;
        auto full = capture_schedule(cap, kScanEnK);
        if (ran.size() > full.size() ||
            !same_train(ran, std::vector<CapturePulse>(full.begin(), full.begin() + ran.size())))
          h.error("the cut train is no prefix of " + capture_text(cap));
        cut += !ran.empty() && ran.size() < full.size();
      }
      ++cases;
      if (h.errors() != before)
        std::printf("failing case: window %d, ABORT taken %+d edges from its last shift, %s\n",
                    window, offset, capture_text(cap).c_str());
    }
  }
}

// BIST runs with the trains of the longest settings and of settings whose
// order differs across the boundary
int test_check_abort_train(const TestContext& t) {
  const std::vector<std::pair<CaptureCfg, CaptureCfg>> pairs = {
      {CaptureCfg{1, 4, false, 6}, CaptureCfg{4, 4, true, 6}},
      {CaptureCfg{4, 1, true, 0}, CaptureCfg{2, 3, false, 3}},
      {CaptureCfg{3, 2, false, 5}, CaptureCfg{1, 1, true, 0}},
  };
  int errors = 0, cases = 0, cut = 0;
  for (size_t n = 0; n < pairs.size(); ++n) {
    std::mt19937_64 rng(t.seed + n);
    RunSpec spec = basic_spec(3, 3, 2, t.seed + n);
    spec.records.resize(3);
    for (int i = 0; i < 3; ++i) {
      spec.records[size_t(i)].index = i;
      spec.records[size_t(i)].seed = rng() | 1;
      spec.records[size_t(i)].cap = i == 1 ? pairs[n].second : pairs[n].first;
      spec.records[size_t(i)].low_toggle = int(rng() % 8);
    }
    make_records(spec, rng, false);
    std::printf("--- %s, then %s\n", capture_text(pairs[n].first).c_str(),
                capture_text(pairs[n].second).c_str());
    Harness h(t.argc, t.argv, t.seed + n, faulty(spec));
    abort_sweep(h, spec, cases, cut, false, nullptr);
    errors += h.errors();
  }
  std::printf("%d ABORT cases, %d cut a train short\n", cases, cut);
  if (!cut) {
    std::printf("ERROR no ABORT cut a train short\n");
    ++errors;
  }
  return errors;
}

// The same sweep in manufacturing mode, tester attached
int test_check_abort_train_mfg(const TestContext& t) {
  const std::vector<CaptureCfg> settings = {CaptureCfg{1, 4, false, 6}, CaptureCfg{4, 4, true, 6},
                                            CaptureCfg{2, 1, true, 2}};
  int errors = 0, cases = 0, cut = 0;
  for (size_t n = 0; n < settings.size(); ++n) {
    std::mt19937_64 rng(t.seed + n);
    PartitionConfig part;
    part.length = 3;
    part.logic_seed = t.seed * 613 + 11 + n;
    MfgRunSpec mfg = mfg_spec(part, 3, 2, t.seed + n);
    mfg.cfg.mfg_capture = settings[n];
    mfg_streams(mfg, rng, 4);
    mfg_masks(mfg, rng, 4);
    RunSpec spec = basic_spec(3, 3, 2, t.seed + n);
    std::printf("--- manufacturing, %s\n", capture_text(settings[n]).c_str());
    Harness h(t.argc, t.argv, t.seed + n, part);
    abort_sweep(h, spec, cases, cut, true, &mfg);
    errors += h.errors();
  }
  std::printf("%d ABORT cases, %d cut a train short\n", cases, cut);
  if (!cut) {
    std::printf("ERROR no ABORT cut a train short\n");
    ++errors;
  }
  return errors;
}

// ABORT taken at every cycle from the clamp to the end of a run whose
// interval 1 mismatches once and is retried, or, with diag set, fails from
// interval 1 on and is re-run with DIAG_EN, with long trains that differ
// across the boundaries. Before the exit it ends aborted with cause 1, and
// cause 0 once a mismatch was seen. Once the exit has started, or after the
// last shift, the run may end as the model predicts.
int run_abort_every_cycle(const TestContext& t, bool diag) {
  std::mt19937_64 rng(t.seed);
  const int length = 2, patterns = 2, intervals = 3;
  RunSpec spec = basic_spec(length, intervals, patterns, t.seed);
  spec.cfg.retry_limit = 1;
  spec.cfg.diag_en = diag;
  spec.records.resize(size_t(intervals));
  const CaptureCfg caps[3] = {{1, 4, false, 6}, {4, 4, true, 6}, {3, 1, true, 2}};
  for (int i = 0; i < intervals; ++i) {
    spec.records[size_t(i)].index = i;
    spec.records[size_t(i)].seed = rng() | 1;
    spec.records[size_t(i)].cap = caps[i];
    spec.records[size_t(i)].low_toggle = 5 + i;
  }
  make_records(spec, rng, false);
  const int expected = diag ? kResultFail : kResultIntermittent;
  if (diag) {
    good_diag_table(spec.cfg, spec.records, spec.part);
    place_tables(spec.records);
    pick_fault(spec, rng, patterns, 1 << 30, kResultFail);
  } else {
    pick_intermittent_fault(spec, rng, 1, patterns, 2 * patterns - 1);
  }
  Predictions p = predict_both(spec);
  print_records(spec);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  if (p.after.result != expected) h.error("test setup: no fault found");

  // Reference run without ABORT, for the span to sweep
  h.power_on_reset();
  load_image(h, spec);
  configure(h, spec);
  start(h);
  uint64_t clamp = 0;
  h.wait_for([&] { return h.clamp_en(); }, 2000, "clamp_en");
  clamp = h.cycle() - h.start_cycle;
  h.wait_run_end(100000);
  h.ticks(16);
  const RunPrediction& reference = expect_either(h, read_log(h), p);
  if (diag) {
    expect_diag_log(h, reference);
    if (reference.diag_rerun_windows.empty()) h.error("test setup: the model runs no re-run");
  }
  const uint64_t rh_req = h.rh_req_rise_cycle - h.start_cycle;
  const uint64_t last_shift = h.last_shift_cycle - h.start_cycle;
  std::printf("reference run: clamp %llu, last shift %llu, rh_req %llu cycles after START\n",
              (unsigned long long)clamp, (unsigned long long)last_shift,
              (unsigned long long)rh_req);
  if (h.errors()) return h.errors();

  int aborted = 0, finished = 0, wrong = 0;
  for (uint64_t offset = clamp; offset <= rh_req + 4 && wrong < 5; ++offset) {
    const int before = h.errors();
    h.power_on_reset();
    load_image(h, spec);
    configure(h, spec);
    start(h);
    const uint64_t target = h.start_cycle + offset;
    if (!h.wait_for([&] { return h.cycle() + 2 >= target; }, 100000, "the ABORT's setup phase"))
      break;
    const bool exit_started = h.rh_req_rise_count > 0;
    h.start_apb(true, kRegCtrl, kCtrlAbort);
    h.wait_for([&] { return h.apb_done(); }, 20, "ABORT write");
    if (h.apb_last().slverr) h.error("ABORT refused");
    const uint64_t abort_cycle = h.cycle();
    if (h.wait_for([&] { return h.rh_req_rise_count > 0; }, 1000, "rh_req") && !exit_started &&
        h.rh_req_rise_cycle > abort_cycle && h.rh_req_rise_cycle - abort_cycle > 256)
      h.error("ABORT to rh_req over 256 cycles");
    h.wait_run_end(100000);
    h.ticks(16);
    Log log = read_log(h);
    expect_no_check_alarm(h, log);
    expect_idle_outputs(h);
    // The harness marks the handoff only after a shift
    bool handoff = h.shifts_this_run ? h.handoff_done : !h.resetctl.ack && !h.resetctl.seen_req;
    if (!handoff) h.error("reset handoff did not complete");
    if (result_code(log.result) == kResultAborted) {
      ++aborted;
      if (exit_started) h.error("an ABORT in the exit was logged");
      if (!(log.cause & kCauseAbort)) h.error("aborted run without cause 1");
      if (log.cause & ~(kCauseAbort | kCauseMismatch))
        h.error("CAUSE has bits the run cannot raise");
      expect_error_pair(h, true);
    } else {
      ++finished;
      if (!exit_started && offset < last_shift)
        h.error("ABORT in the windows did not abort the run");
      expect_either(h, log, p);
    }
    if (h.errors() != before) {
      std::printf("failing case: ABORT taken %llu cycles after START: RESULT %u CAUSE 0x%05x\n",
                  (unsigned long long)offset, result_code(log.result), log.cause);
      ++wrong;
    }
  }
  std::printf("%d runs aborted, %d ended as the model predicts\n", aborted, finished);
  return h.errors();
}

int test_check_abort_every_cycle(const TestContext& t) { return run_abort_every_cycle(t, false); }
int test_check_abort_every_cycle_diag(const TestContext& t) {
  return run_abort_every_cycle(t, true);
}

// A droop warning raised at each edge of a train and around it. Under
// DROOP.LIMIT the run ends as the model predicts and the train keeps every
// pulse, and one held past LIMIT aborts with the droop cause alone.
int test_check_droop_train(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int length = 3, patterns = 2;
  RunSpec spec = basic_spec(length, 3, patterns, t.seed);
  spec.records.resize(3);
  const CaptureCfg caps[3] = {{2, 4, false, 5}, {4, 3, true, 6}, {1, 1, false, 0}};
  for (int i = 0; i < 3; ++i) {
    spec.records[size_t(i)].index = i;
    spec.records[size_t(i)].seed = rng() | 1;
    spec.records[size_t(i)].cap = caps[i];
    spec.records[size_t(i)].low_toggle = 2 + i;
  }
  make_records(spec, rng, false);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  Predictions p = predict_both(spec);
  int cases = 0;
  for (int over_limit = 0; over_limit < 2; ++over_limit) {
    spec.droop = over_limit ? (40u << 16 | 16) : (4000u << 16 | 16);
    for (int window = patterns - 1; window <= patterns; ++window) {
      const CaptureCfg& cap = spec.records[size_t(window / patterns)].cap;
      const int distance = capture_distance(cap, 0, kScanEnK);
      for (int offset = -3; offset <= distance + 4; offset += over_limit ? 3 : 1) {
        const int before = h.errors();
        h.power_on_reset();
        h.record_shift_windows = true;
        load_image(h, spec);
        configure(h, spec);
        start(h);
        if (!run_to_train(h, length, window, offset)) return h.errors();
        h.ticks(2);
        h.droop_warn = true;
        if (over_limit) {
          h.wait_for([&] { return h.rh_req_rise_count > 0; }, 2000, "rh_req after LIMIT");
          h.droop_warn = false;
          StopExpect stop{kResultAborted, kCauseDroop};
          stop.max_cycles = 20000;
          expect_no_check_alarm(h, expect_stopped_run(h, stop));
        } else {
          h.ticks(24);
          h.droop_warn = false;
          h.wait_run_end(100000);
          h.ticks(16);
          const RunPrediction& seen = expect_either(h, read_log(h), p);
          expect_idle_outputs(h);
          expect_windows(h, spec, seen, false);
        }
        // The train the warning met keeps all its pulses
        if (size_t(window) < h.windows.size() &&
            !same_train(h.windows[size_t(window)].pulses, capture_schedule(cap, kScanEnK)))
          h.error("the train of window " + std::to_string(window) + " lost pulses");
        ++cases;
        if (h.errors() != before)
          std::printf(
              "failing case: warning %s LIMIT, window %d, raised %+d edges from its last shift\n",
              over_limit ? "over" : "under", window, offset);
      }
    }
  }
  std::printf("%d droop cases\n", cases);
  return h.errors();
}

// In manufacturing mode a warning at each edge of a train aborts the run
int test_check_droop_train_mfg(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  PartitionConfig part;
  part.length = 3;
  part.logic_seed = t.seed * 613 + 11;
  MfgRunSpec mfg = mfg_spec(part, 2, 2, t.seed);
  mfg.cfg.mfg_capture = CaptureCfg{3, 4, true, 4};
  mfg_streams(mfg, rng, 4);
  mfg_masks(mfg, rng, 4);
  Harness h(t.argc, t.argv, t.seed, part);
  const int distance = capture_distance(mfg.cfg.mfg_capture, 1, kScanEnK);
  int cases = 0;
  for (int offset = -3; offset <= distance + 4; ++offset) {
    const int before = h.errors();
    h.power_on_reset();
    auto prediction = predict_manufacturing(mfg.cfg, mfg.mfg, mfg.part, mfg.solution.tester_si);
    Tester tester(prediction, mfg.solution.tester_si);
    h.tester = [&tester](uint64_t cycle, uint8_t so) { return tester.edge(cycle, so); };
    h.allowed_captures.clear();
    mfg_configure(h, mfg);
    h.begin_run();
    if (!h.write(kRegCtrl, kCtrlStart)) h.error("START refused");
    if (!run_to_train(h, 3, 1, offset)) {
      h.tester = nullptr;
      return h.errors();
    }
    h.ticks(2);
    h.droop_warn = true;
    h.wait_for([&] { return h.rh_req_rise_count > 0; }, 1000, "rh_req after the warning");
    h.droop_warn = false;
    StopExpect stop{kResultAborted, kCauseDroop};
    stop.max_cycles = 20000;
    expect_no_check_alarm(h, expect_stopped_run(h, stop));
    h.tester = nullptr;
    ++cases;
    if (h.errors() != before)
      std::printf("failing case: warning raised %+d edges from the last shift\n", offset);
  }
  std::printf("%d droop cases\n", cases);
  return h.errors();
}

// Runs back to back without rst_n: quiesce cancels by a deny, an ABORT and a
// bad header, a mid-train ABORT and manufacturing runs between BIST runs
// with other settings. The checks must come out of every ending clean.
int test_check_run_sequence(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(4, 2, 3, t.seed);
  spec.records.resize(2);
  for (int i = 0; i < 2; ++i) {
    spec.records[size_t(i)].index = i;
    spec.records[size_t(i)].seed = rng() | 1;
    spec.records[size_t(i)].cap = CaptureCfg{4 - i, 4, i == 0, 6 - i};
    spec.records[size_t(i)].low_toggle = 7 - i;
  }
  make_records(spec, rng, false);
  Predictions p = predict_both(spec);
  PartitionConfig part = spec.part;
  MfgRunSpec mfg = mfg_spec(part, 2, 3, t.seed);
  mfg.cfg.mfg_capture = CaptureCfg{1, 2, true, 3};
  mfg.mode_register = 1 | 1u << 1 | 1u << 2 | 2u << 4;
  mfg_streams(mfg, rng, 6);
  mfg_masks(mfg, rng, 3);

  Harness h(t.argc, t.argv, t.seed, part);
  h.strict_timing = false;
  h.power_on_reset();
  auto clear = [&] {
    if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
  };
  auto step = [&](const char* what) { std::printf("--- %s\n", what); };

  step("deny on port 1");
  load_image(h, spec);
  h.qport[1].mode = QMode::DENY;
  configure(h, spec);
  start(h);
  StopExpect deny{kResultAborted, kCauseDeny};
  deny.rh_req_rises = 0;
  deny.shifted = false;
  expect_no_check_alarm(h, expect_stopped_run(h, deny));
  h.qport[1].mode = QMode::ACCEPT;
  clear();

  step("BIST run after the cancel");
  run_bist(h, spec, p);
  clear();

  step("ABORT in the quiesce");
  for (auto& q : h.qport) q.latency = 300;
  load_image(h, spec);
  configure(h, spec);
  start(h);
  h.wait_for([&] { return h.q_reqn() == 0; }, 200, "q_reqn low");
  h.ticks(20);
  if (h.apb(true, kRegCtrl, kCtrlAbort).slverr) h.error("ABORT refused");
  StopExpect quiesce{kResultAborted, kCauseAbortQuiesce};
  quiesce.rh_req_rises = 0;
  quiesce.shifted = false;
  quiesce.max_cycles = 20000;
  expect_no_check_alarm(h, expect_stopped_run(h, quiesce));
  for (auto& q : h.qport) q.latency = 3;
  clear();

  step("manufacturing run after the cancel");
  run_mfg(h, mfg);
  clear();

  step("BIST run after the manufacturing run");
  run_bist(h, spec, p);
  clear();

  step("ABORT in the last train of interval 0");
  load_image(h, spec);
  configure(h, spec);
  start(h);
  if (run_to_train(h, 4, 2, 6)) {
    if (h.apb(true, kRegCtrl, kCtrlAbort).slverr) h.error("ABORT refused");
    StopExpect abort{kResultAborted, kCauseAbort};
    expect_no_check_alarm(h, expect_stopped_run(h, abort));
  }
  clear();

  step("manufacturing run after the ABORT");
  run_mfg(h, mfg);
  clear();

  step("bad header");
  for (auto& q : h.qport) q.latency = 300;
  load_image(h, spec);
  h.otp.image.put(0, header_word(2) ^ uint64_t(1) << 40);
  configure(h, spec);
  start(h);
  StopExpect header{kResultBistFault, kCauseBadHeader};
  header.rh_req_rises = 0;
  header.shifted = false;
  expect_stopped_run(h, header);
  for (auto& q : h.qport) q.latency = 3;
  clear();

  step("BIST run after the bad header");
  run_bist(h, spec, p);
  return h.errors();
}

// Manufacturing runs with the tester outputs in use: several lengths,
// interval shapes and capture settings, X sources under base masks and
// overrides, MODE bits that have no effect here, and one run that leaves an
// X open, which the tester skips
int test_check_mfg_tester(const TestContext& t) {
  struct Shape {
    int length, intervals, patterns, x_sources;
    bool leave_x_open;
  };
  const Shape shapes[] = {{16, 2, 4, 4, false},
                          {7, 4, 3, 6, false},
                          {1, 3, 2, 2, false},
                          {24, 1, 6, 5, false},
                          {12, 2, 3, 3, true}};
  int errors = 0;
  for (size_t n = 0; n < sizeof shapes / sizeof shapes[0]; ++n) {
    const Shape& shape = shapes[n];
    std::mt19937_64 rng(t.seed + n);
    PartitionConfig part;
    part.length = shape.length;
    part.logic_seed = t.seed * 613 + 11 + n;
    const int total = shape.intervals * shape.patterns;
    for (int x = 0; x < shape.x_sources; ++x) {
      int first = int(rng() % uint64_t(total));
      part.xs.push_back(XSource{int(rng() % kNumChains), int(rng() % uint64_t(shape.length)), first,
                                first + int(rng() % 3)});
    }
    MfgRunSpec spec = mfg_spec(part, shape.intervals, shape.patterns, t.seed + n);
    spec.cfg.mfg_capture = random_capture(rng);
    spec.mode_register =
        1 | uint32_t(rng() % 2) << 1 | uint32_t(rng() % 2) << 2 | uint32_t(rng() % 4) << 4;
    mfg_streams(spec, rng, std::min(12, 2 * shape.length));
    int x_overrides = mfg_masks(spec, rng, 4);
    if (shape.leave_x_open) {
      auto open = predict_manufacturing(spec.cfg, MfgConfig{}, spec.part, spec.solution.tester_si);
      for (int u = 0; u < spec.patterns(); ++u)
        for (int g = 0; g < kChainWords; ++g) {
          spec.mfg.mask[size_t(g)] &= ~open.x_chains[size_t(u)][size_t(g)];
        }
      spec.mfg.overrides.clear();
      x_overrides = 0;
    }
    std::printf("--- L %d I %d P %d, %s, %zu overrides (%d over an X), MODE 0x%x\n", shape.length,
                shape.intervals, shape.patterns, capture_text(spec.cfg.mfg_capture).c_str(),
                spec.mfg.overrides.size(), x_overrides, spec.mode_register);
    Harness h(t.argc, t.argv, t.seed + n, part);
    h.power_on_reset();
    MfgResult result = run_mfg(h, spec);
    std::printf("%d slots strobed, %d X bits skipped\n", result.strobed, result.x_bits_skipped);
    if (shape.leave_x_open && !result.prediction.x_reached_outputs)
      h.error("test setup: the open X reaches no tester output");
    if (!shape.leave_x_open && result.prediction.x_reached_outputs)
      h.error("test setup lets an X reach tester_so");
    if (h.errors()) std::printf("failing case: shape %zu\n", n);
    errors += h.errors();
  }
  return errors;
}

// X sources in BIST mode. The partition model drives every X bit as a random
// 0 or 1, so these runs are 2-state: they show that masked X values, and the
// chains' random values under a mask, raise no check, and say nothing about
// X pessimism in 4-state simulation.
int test_check_xmask(const TestContext& t) {
  int errors = 0;
  for (int variant = 0; variant < 3; ++variant) {
    std::mt19937_64 rng(t.seed + uint64_t(variant));
    const int length = 10, intervals = 4, patterns = 4;
    RunSpec spec = basic_spec(length, intervals, patterns, t.seed + uint64_t(variant));
    spec.cfg.retry_limit = variant == 0 ? 2 : 1;
    spec.cfg.diag_en = variant == 1;
    spec.records.resize(size_t(intervals));
    for (int i = 0; i < intervals; ++i) {
      spec.records[size_t(i)].index = i;
      spec.records[size_t(i)].seed = rng() | 1;
      // One pulse per domain on one edge keeps an X in its own flop
      spec.records[size_t(i)].cap = i % 2 ? CaptureCfg{1, 1, true, 0} : random_capture(rng);
      spec.records[size_t(i)].low_toggle = int(rng() % 8);
    }
    // Whole-run X sources go under the base, single-capture ones in the odd
    // intervals under an override of their pattern only
    for (int g = 0; g < kChainGroups; ++g)
      spec.part.xs.push_back(
          XSource{64 * g + int(rng() % 64), int(rng() % uint64_t(length)), 0, 1 << 30});
    std::vector<std::pair<int, int>> single;  // chain, run pattern
    // Retries and re-runs come from interval 2 on and move the later capture
    // numbers, so those runs keep the single-capture sources in interval 1
    for (int n = 0; n < 4; ++n) {
      int interval = variant == 2 ? 1 + 2 * int(rng() % 2) : 1,
          pattern = int(rng() % uint64_t(patterns));
      int chain = int(rng() % kNumChains), capture = interval * patterns + pattern;
      spec.part.xs.push_back(XSource{chain, int(rng() % uint64_t(length)), capture, capture});
      single.push_back({chain, capture});
    }
    make_records(spec, rng, false, 3);
    for (auto& entry : single) {
      IntervalRecord& record = spec.records[size_t(entry.second / patterns)];
      set_bit(record.mask, entry.first, false);
    }
    for (auto& x : spec.part.xs)
      if (x.last_capture > x.first_capture)
        for (auto& record : spec.records) set_bit(record.mask, x.chain, true);
    for (auto& entry : single) {
      IntervalRecord& record = spec.records[size_t(entry.second / patterns)];
      int pattern = entry.second % patterns, group = entry.first / 64;
      bool merged = false;
      for (auto& o : record.overrides)
        if (o.pattern == pattern && o.group == group) {
          o.mask |= uint64_t(1) << (entry.first % 64);
          merged = true;
        }
      if (!merged)
        record.overrides.push_back(OverrideEntry{
            pattern, group, record.mask[size_t(group)] | uint64_t(1) << (entry.first % 64)});
      std::sort(
          record.overrides.begin(), record.overrides.end(),
          [](const OverrideEntry& a, const OverrideEntry& b) { return a.pattern < b.pattern; });
    }
    good_signatures(spec.cfg, spec.records, spec.part);
    if (variant == 1) good_diag_table(spec.cfg, spec.records, spec.part);
    place_tables(spec.records);

    bool found = true;
    if (variant == 0)
      pick_intermittent_fault(spec, rng, 2, 2 * patterns, 3 * patterns - 1);
    else if (variant == 1)
      found = pick_fault(spec, rng, 2 * patterns, 1 << 30, kResultFail);
    Predictions p = predict_both(spec);
    std::printf("--- variant %d: %zu X sources, model RESULT %d\n", variant, spec.part.xs.size(),
                p.after.result);
    print_records(spec);
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    h.strict_timing = false;
    if (!found || (variant == 0 && p.after.result != kResultIntermittent))
      h.error("test setup: no fault found");
    if (p.after.x_reached_misr || p.before.x_reached_misr)
      h.error("test setup lets an X reach the MISR");
    for (auto& record : spec.records)
      if (bad_override_entry(record, spec.cfg.pattern_last) >= 0)
        h.error("test setup: broken override table");
    h.power_on_reset();
    const RunPrediction& seen = run_bist(h, spec, p);
    if (variant == 1) expect_diag_log(h, seen);
    if (h.errors()) std::printf("failing case: variant %d\n", variant);
    errors += h.errors();
  }
  return errors;
}

const bool registered = register_tests({
    {"check_capture_bist", test_check_capture_bist},
    {"check_capture_mfg", test_check_capture_mfg},
    {"check_toggle_retry", test_check_toggle_retry},
    {"check_toggle_diag", test_check_toggle_diag},
    {"check_abort_train", test_check_abort_train},
    {"check_abort_train_mfg", test_check_abort_train_mfg},
    {"check_abort_every_cycle", test_check_abort_every_cycle},
    {"check_abort_every_cycle_diag", test_check_abort_every_cycle_diag},
    {"check_droop_train", test_check_droop_train},
    {"check_droop_train_mfg", test_check_droop_train_mfg},
    {"check_run_sequence", test_check_run_sequence},
    {"check_mfg_tester", test_check_mfg_tester},
    {"check_xmask", test_check_xmask},
});

}  // namespace

}  // namespace uvl
