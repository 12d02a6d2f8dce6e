// Top-level tests
#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <string>

#include "tests.h"

namespace uvl {

void metric(const char* name, long long value) { std::printf("metric %s %lld\n", name, value); }

CaptureCfg random_capture(std::mt19937_64& rng) {
  CaptureCfg cap;
  cap.pulses_a = 1 + int(rng() % 4);
  cap.pulses_b = 1 + int(rng() % 4);
  cap.b_first = rng() & 1;
  cap.stagger = int(rng() % 7);
  return cap;
}

uint32_t run_register(const RunConfig& cfg) {
  return uint32_t(cfg.interval_last) | uint32_t(cfg.pattern_last) << 8 |
         uint32_t(cfg.shift_len) << 16;
}

uint32_t mode_register(const RunConfig& cfg) {
  return uint32_t(cfg.mode) | uint32_t(cfg.diag_en) << 1 | uint32_t(cfg.stop_on_fail) << 2 |
         uint32_t(cfg.retry_limit) << 4;
}

// Records with random seeds and capture settings, masks that cover the X map
// plus a few random chains, and expected signatures from the model
void make_records(RunSpec& spec, std::mt19937_64& rng, bool random_caps, int extra_masked) {
  int intervals = spec.cfg.interval_last + 1;
  if (spec.records.empty()) {
    spec.records.resize(intervals);
    for (int i = 0; i < intervals; ++i) {
      IntervalRecord& record = spec.records[i];
      record.index = i;
      if (random_caps) record.cap = random_capture(rng);
      record.seed = rng() | 1;
    }
  }
  std::vector<Bits512> x = x_masks(spec.cfg, spec.records, spec.part);
  for (int i = 0; i < intervals; ++i) {
    IntervalRecord& record = spec.records[i];
    record.mask = x[i];
    for (int n = 0; n < extra_masked; ++n) set_bit(record.mask, int(rng() % kNumChains), true);
  }
  good_signatures(spec.cfg, spec.records, spec.part);
}

PartitionConfig faulty(const RunSpec& spec) {
  PartitionConfig part = spec.part;
  part.faults = spec.faults;
  return part;
}

std::vector<std::pair<uint32_t, uint32_t>> config_writes(const RunSpec& spec) {
  return {{kRegMode, mode_register(spec.cfg)}, {kRegRun, run_register(spec.cfg)},
          {kRegDroop, spec.droop},             {kRegWdogQch, spec.wdog_qch},
          {kRegWdogOtp, spec.wdog_otp},        {kRegWdogReset, spec.wdog_reset},
          {kRegWdogProgress, spec.wdog_progress}};
}

void configure(Harness& h, const RunSpec& spec) {
  for (const auto& [addr, value] : config_writes(spec)) {
    if (h.write(addr, value)) continue;
    char text[64];
    std::snprintf(text, sizeof text, "configuration write of 0x%03x refused", addr);
    h.error(text);
  }
}

RegisterModel configured_model(const RunSpec& spec, RequestSide side, bool started) {
  RegisterModel regs;
  for (const auto& [addr, value] : config_writes(spec)) regs.write(side, addr, value);
  if (started) regs.write(side, kRegCtrl, kCtrlStart);
  return regs;
}

void load_image(Harness& h, const RunSpec& spec) {
  h.otp.image = build_image(spec.records, int(spec.records.size()));
  h.otp.records = int(spec.records.size());
  h.allowed_captures.clear();
  for (auto& record : spec.records) h.allowed_captures.push_back(record.cap);
}

void start(Harness& h) {
  h.begin_run();
  if (!h.write(kRegCtrl, kCtrlStart)) h.error("START refused");
}

void begin(Harness& h, const RunSpec& spec) {
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  start(h);
}

Log read_log(Harness& h) {
  Log log;
  log.result = h.read(kRegResult);
  log.cause = h.read(kRegCause);
  log.class_lo = h.read(kRegClassLo);
  log.class_hi = h.read(kRegClassHi);
  log.retries = h.read(kRegRetries);
  log.sig_lo = h.read(kRegSigLo);
  log.sig_hi = h.read(kRegSigHi);
  log.otp_status = h.read(kRegOtpStatus);
  log.status = h.read(kRegStatus);
  return log;
}

void expect_eq(Harness& h, const char* what, uint64_t seen, uint64_t expected) {
  if (seen != expected) {
    char text[200];
    std::snprintf(text, sizeof text, "%s: expected 0x%llx, seen 0x%llx", what,
                  (unsigned long long)expected, (unsigned long long)seen);
    h.error(text);
  }
}

void expect_error_pair(Harness& h, bool error) {
  expect_eq(h, "safe_err_p", h.safe_err_p(), error);
  expect_eq(h, "safe_err_n", h.safe_err_n(), !error);
}

// After a run the partition is back in functional mode
void expect_idle_outputs(Harness& h) {
  expect_eq(h, "clamp_en after the run", h.clamp_en(), 0);
  expect_eq(h, "scan_en after the run", h.scan_en(), 0);
  expect_eq(h, "rh_req after the run", h.rh_req(), 0);
  expect_eq(h, "q_reqn after the run", h.q_reqn(), (1u << kNumQPorts) - 1);
}

Log expect_stopped_run(Harness& h, const StopExpect& expect) {
  h.wait_run_end(expect.max_cycles);
  h.ticks(16);
  Log log = read_log(h);
  expect_eq(h, "RESULT", result_code(log.result), expect.result);
  expect_eq(h, "CAUSE", log.cause & expect.cause_mask, expect.cause);
  expect_eq(h, "rh_req rises", h.rh_req_rise_count, uint64_t(expect.rh_req_rises));
  if (!expect.rh_req_rises) expect_eq(h, "clamp_en rises", h.clamp_rise_count, 0);

  // The harness marks the handoff done only after a shift, so a run stopped
  // before its first shift is checked at the reset controller instead
  if (expect.shifted && !h.shifts_this_run) h.error("the run stopped before its first shift");
  bool handoff = expect.shifted ? h.handoff_done : !h.resetctl.ack && !h.resetctl.seen_req;
  if (expect.rh_req_rises && !handoff) h.error("reset handoff did not complete");
  expect_idle_outputs(h);
  expect_error_pair(h, true);
  return log;
}

// Whole-log comparison against the model
void expect_prediction(Harness& h, const Log& log, const RunPrediction& p) {
  expect_eq(h, "RESULT", result_code(log.result), uint32_t(p.result));
  expect_eq(h, "RESULT.ERROR", (log.result >> 4) & 1,
            p.result != kResultPass && p.result != kResultComplete);
  expect_eq(h, "CAUSE", log.cause, p.cause);
  expect_eq(h, "CLASS_LO", log.class_lo, p.class_lo);
  expect_eq(h, "CLASS_HI", log.class_hi, p.class_hi);
  expect_eq(h, "RETRIES", log.retries, p.retries_reg);
  expect_eq(h, "SIG_LO", log.sig_lo, uint32_t(p.last_signature));
  expect_eq(h, "SIG_HI", log.sig_hi, uint32_t(p.last_signature >> 32));
  expect_eq(h, "STATUS.ERROR", (log.status >> 16) & 1,
            p.result != kResultPass && p.result != kResultComplete);
  expect_error_pair(h, p.result != kResultPass && p.result != kResultComplete);
  if (p.x_reached_misr) h.error("test setup lets an X reach the MISR");
}

// Cycle budget of a run without stalls: every window shifts L times, slots are
// 4 edges and each capture costs the model's d
void expect_shift_span(Harness& h, const RunSpec& spec, int windows) {
  int intervals = spec.cfg.interval_last + 1, patterns = spec.cfg.pattern_last + 1;
  long long span = 0;
  if (!windows) windows = intervals * patterns + 1;
  for (int w = 0; w < windows; ++w) {
    span += 4LL * (spec.cfg.shift_len - 1);
    if (w + 1 < windows)
      span += capture_distance(spec.records[w / patterns].cap, 0, kScanEnK);
  }
  expect_eq(h, "edges from the first to the last shift", h.last_shift_cycle - h.first_shift_cycle,
            uint64_t(span));
  expect_eq(h, "shift pulses", h.shifts_this_run, uint64_t(windows) * spec.cfg.shift_len);
}

// A complete run from reset, checked against the model
RunPrediction run_and_check(Harness& h, RunSpec& spec, bool power_on, uint64_t max_cycles) {
  load_image(h, spec);
  if (power_on) h.power_on_reset();
  configure(h, spec);
  start(h);
  h.wait_run_end(max_cycles);
  h.ticks(16);
  Log log = read_log(h);
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  expect_prediction(h, log, p);
  expect_idle_outputs(h);
  if (!h.handoff_done && h.rh_req_rise_count) h.error("reset handoff did not complete");
  return p;
}

void pick_intermittent_fault(RunSpec& spec, std::mt19937_64& rng, int interval, int first,
                             int last) {
  for (int attempt = 0; attempt < 64; ++attempt) {
    Fault fault{Fault::Kind(rng() % 2), int(rng() % kNumChains), int(rng() % spec.cfg.shift_len),
                first, last};
    if (bit_of(spec.records[size_t(interval)].mask, fault.chain)) continue;
    spec.faults = {fault};
    if (predict(spec.cfg, spec.records, faulty(spec)).result == kResultIntermittent) break;
  }
}

RunSpec basic_spec(int length, int intervals, int patterns, uint64_t seed) {
  RunSpec spec;
  spec.cfg.shift_len = length;
  spec.cfg.interval_last = intervals - 1;
  spec.cfg.pattern_last = patterns - 1;
  spec.cfg.x_seed = seed;
  spec.cfg.scan_en_part_stages = kScanEnPartStages;
  spec.part.length = length;
  spec.part.logic_seed = seed * 977 + 3;
  return spec;
}

std::string entry_text(const DiagEntry& entry) {
  char text[80];
  std::snprintf(text, sizeof text, "{interval %d, pattern %d, groups 0x%08x}", entry.interval,
                entry.pattern, entry.groups);
  return text;
}

std::vector<DiagEntry> drain_fifo(Harness& h, int limit) {
  std::vector<DiagEntry> entries;
  for (int n = 0; n < limit; ++n) {
    uint32_t head = h.read(kRegFifoHead);
    if (!(head & 1)) {
      if (head) h.error("FIFO_HEAD has fields set without VALID");
      break;
    }
    DiagEntry entry;
    entry.interval = int((head >> 8) & 0xF);
    entry.pattern = int((head >> 16) & 0xFF);
    entry.groups = h.read(kRegFifoPop);
    entries.push_back(entry);
  }
  return entries;
}

void expect_diag_log(Harness& h, const RunPrediction& p) {
  expect_eq(h, "DIAG_RUN", h.read(kRegDiagRun), p.diag_run);
  expect_eq(h, "DIAG_CLEAN", h.read(kRegDiagClean), p.diag_clean);
  expect_eq(h, "FIFO_STATUS", h.read(kRegFifoStatus), fifo_status_register(p));
  if (p.x_reached_diag) h.error("test setup lets an X reach a diagnostic signature");
  if (!p.fifo.empty()) expect_eq(h, "FIFO_HEAD", h.read(kRegFifoHead), fifo_head_register(p.fifo[0]));
  std::vector<DiagEntry> seen = drain_fifo(h);
  size_t count = std::max(seen.size(), p.fifo.size());
  for (size_t n = 0; n < count; ++n) {
    std::string expected = n < p.fifo.size() ? entry_text(p.fifo[n]) : "none";
    std::string got = n < seen.size() ? entry_text(seen[n]) : "none";
    if (expected != got)
      h.error("FIFO entry " + std::to_string(n) + ": expected " + expected + ", seen " + got);
  }
  expect_eq(h, "FIFO_POP when empty", h.read(kRegFifoPop), 0);
  expect_eq(h, "FIFO_STATUS.COUNT after draining", h.read(kRegFifoStatus) & 0x1F, 0);
}

namespace {

// Tests

int test_registers(const TestContext& t) {
  Harness h(t.argc, t.argv, t.seed, PartitionConfig{8});
  h.power_on_reset();
  expect_eq(h, "ID", h.read(kRegId), 0x55564C42);
  expect_eq(h, "VERSION", h.read(kRegVersion), kVersionValue);
  expect_eq(h, "STATUS", h.read(kRegStatus) & ~(3u << 18), 0);
  expect_eq(h, "MODE", h.read(kRegMode), 0);
  expect_eq(h, "RUN", h.read(kRegRun), 0x00C8FF0F);
  expect_eq(h, "CAPTURE", h.read(kRegCapture), 0);
  expect_eq(h, "DROOP", h.read(kRegDroop), 0x10000040);
  expect_eq(h, "WDOG_QCH", h.read(kRegWdogQch), 4096);
  expect_eq(h, "WDOG_OTP", h.read(kRegWdogOtp), 1024);
  expect_eq(h, "WDOG_RESET", h.read(kRegWdogReset), 65535);
  expect_eq(h, "WDOG_PROGRESS", h.read(kRegWdogProgress), 4096);
  for (uint32_t addr = kRegResult; addr <= kRegOtpStatus; addr += 4)
    expect_eq(h, "log register after reset", h.read(addr), 0);
  expect_eq(h, "CTRL reads 0", h.read(kRegCtrl), 0);
  expect_error_pair(h, false);

  // q_active starts nothing and has no status bit
  h.q_active = 2;
  h.ticks(10);
  expect_eq(h, "STATUS with port 1 active", h.read(kRegStatus), 0);
  h.q_active = 3;
  h.ticks(10);
  expect_eq(h, "STATUS with both ports active", h.read(kRegStatus), 0);
  return h.errors();
}

int test_bist_l200(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(200, 1, 4, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  RunPrediction p = run_and_check(h, spec);
  expect_eq(h, "model result", p.result, kResultPass);
  expect_shift_span(h, spec);
  metric("l200_p4_start_to_rh_req_cycles", (long long)(h.rh_req_rise_cycle - h.start_cycle));
  metric("l200_p4_start_to_wake_cycles", (long long)(h.wake_cycle - h.start_cycle));
  metric("l200_p4_first_to_last_shift_cycles",
         (long long)(h.last_shift_cycle - h.first_shift_cycle));
  return h.errors();
}

// The default run size, 16 intervals of 256 patterns at L = 200, measured for
// the cycle budget
int test_bist_full(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(200, 16, 256, t.seed);
  make_records(spec, rng);
  // Interval 15 is a top-up interval of 8 deterministic patterns
  const std::vector<TestCube> cubes = add_topup(spec, 15, 8, 0, 60, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  const IntervalRecord& topup = spec.records[15];
  std::printf("interval 15: D %d, C %d, %d stream words\n", topup.topup_patterns, topup.topup_channels,
              stream_length(topup));
  if (!topup_misses(spec.cfg, topup, cubes).empty()) h.error("the model's seed and stream miss care bits");
  RunPrediction p = run_and_check(h, spec, true, 5000000);
  expect_eq(h, "model result", p.result, kResultPass);
  expect_shift_span(h, spec);
  long long shift_span = (long long)(h.last_shift_cycle - h.first_shift_cycle);
  long long budget = 4096LL * 816;
  metric("full_run_start_to_rh_req_cycles", (long long)(h.rh_req_rise_cycle - h.start_cycle));
  metric("full_run_first_to_last_shift_cycles", shift_span);
  metric("full_run_patterns_budget_cycles", budget);
  if (shift_span - 4LL * 199 > budget) h.error("4,096 patterns take more than 4,096 x 816 cycles");
  return h.errors();
}

int test_bist_short(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  int length = 1 + int(rng() % 24);
  RunSpec spec = basic_spec(length, 1, 16, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  std::printf("shift length %d\n", length);
  RunPrediction p = run_and_check(h, spec);
  expect_eq(h, "model result", p.result, kResultPass);
  expect_shift_span(h, spec);
  return h.errors();
}

int test_bist_random(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  int length = 1 + int(rng() % 40);
  int intervals = 1 + int(rng() % 4);
  int patterns = 1 + int(rng() % 6);
  RunSpec spec = basic_spec(length, intervals, patterns, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.otp.latency = 1 + int(rng() % 8);
  for (auto& q : h.qport) q.latency = 1 + int(rng() % 20);
  h.resetctl.latency = 1 + int(rng() % 30);
  std::printf("L %d I %d P %d\n", length, intervals, patterns);
  RunPrediction p = run_and_check(h, spec);
  expect_eq(h, "model result", p.result, kResultPass);
  expect_shift_span(h, spec);
  return h.errors();
}

int test_partition_fault(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(24, 1, 8, t.seed);
  make_records(spec, rng);

  // Pick a stuck-at fault on an unmasked chain that the model sees
  for (int attempt = 0; attempt < 64; ++attempt) {
    Fault fault{Fault::Kind(rng() % 2), int(rng() % kNumChains), int(rng() % 24), 0, 1 << 30};
    if (bit_of(spec.records[0].mask, fault.chain)) continue;
    spec.faults = {fault};
    if (predict(spec.cfg, spec.records, faulty(spec)).result == kResultFail) break;
  }
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  RunPrediction p = run_and_check(h, spec);
  expect_eq(h, "model result", p.result, kResultFail);
  return h.errors();
}

int test_multi_interval_xmask(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int patterns = 3;
  RunSpec spec = basic_spec(16, 4, patterns, t.seed);

  // X sources per interval. The one in chain 77 is captured in the last
  // pattern of interval 1, which is unloaded in the first window of interval 2
  // under interval 1's mask.
  spec.part.xs = {{5, 3, 0, patterns - 1},
                  {300, 15, patterns, 2 * patterns - 1},
                  {77, 9, 2 * patterns - 1, 2 * patterns - 1},
                  {450, 0, 2 * patterns, 3 * patterns - 1},
                  {130, 15, 3 * patterns + 1, 3 * patterns + 1}};
  make_records(spec, rng, true, 8);
  std::vector<Bits512> x = x_masks(spec.cfg, spec.records, spec.part);
  for (int i = 2; i < 4; ++i)
    if (!bit_of(x[i], 77)) set_bit(spec.records[i].mask, 77, false);
  good_signatures(spec.cfg, spec.records, spec.part);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  if (!bit_of(x[1], 77)) h.error("model X map misses chain 77 in interval 1");
  if (bit_of(spec.records[2].mask, 77)) h.error("chain 77 is masked in interval 2");
  RunPrediction p = run_and_check(h, spec);
  expect_eq(h, "model result", p.result, kResultPass);
  expect_shift_span(h, spec);
  return h.errors();
}

// Abort at a chosen point, returns cycles from the ABORT write to rh_req
enum class AbortAt { QUIESCE, SHIFT, LAUNCH_CAPTURE, CAPTURE, EXIT };

int run_abort(const TestContext& t, AbortAt where) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(20, 2, 6, t.seed);
  spec.records.resize(2);
  for (int i = 0; i < 2; ++i) {
    spec.records[i].index = i;
    spec.records[i].seed = rng() | 1;
    // Launch on B at 4, capture on B at 10, A at 10 to 13
    spec.records[i].cap = CaptureCfg{4, 4, true, 6};
  }
  make_records(spec, rng, false);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  if (where == AbortAt::QUIESCE)
    for (auto& q : h.qport) q.latency = 300;
  h.power_on_reset();
  configure(h, spec);
  start(h);

  bool ok = true;
  switch (where) {
    case AbortAt::QUIESCE:
      ok = h.wait_for([&] { return h.q_reqn() == 0; }, 200, "q_reqn low");
      h.ticks(20);
      break;
    case AbortAt::SHIFT:
      ok = h.wait_for([&] { return h.shifts_this_run > 70; }, 20000, "mid-window shift");
      break;
    case AbortAt::LAUNCH_CAPTURE:
      ok = h.wait_for([&] { return h.windows.size() >= 3 && h.capture_open; }, 20000,
                      "launch pulse");
      break;
    case AbortAt::CAPTURE:
      ok = h.wait_for(
          [&] {
            return h.windows.size() >= 5 && h.capture_open && h.windows.back().pulses.size() >= 3;
          },
          20000, "capture pulses");
      break;
    case AbortAt::EXIT:
      ok = h.wait_for([&] { return h.rh_req(); }, 50000, "rh_req");
      break;
  }
  if (!ok) return h.errors();
  size_t pulses_before = h.capture_open ? h.windows.back().pulses.size() : 0;
  uint64_t rh_req_count = h.rh_req_rise_count;
  ApbResult abort = h.apb(true, kRegCtrl, kCtrlAbort);
  uint64_t abort_cycle = h.cycle();
  if (abort.slverr) h.error("ABORT refused");
  if (where == AbortAt::LAUNCH_CAPTURE) {
    auto& pulses = h.windows.back().pulses;
    if (pulses_before != 1 || pulses.size() > 2)
      h.error("abort did not land between the launch and capture pulses");
  }

  if (where != AbortAt::QUIESCE && where != AbortAt::EXIT) {
    h.wait_for([&] { return h.rh_req_rise_count > rh_req_count; }, 1000, "rh_req after ABORT");
    long long cycles = (long long)(h.rh_req_rise_cycle - abort_cycle);
    std::printf("abort to rh_req %lld cycles\n", cycles);
    metric("abort_to_rh_req_cycles", cycles);
    if (cycles > 256) h.error("abort to rh_req over 256 cycles");
  }
  if (where == AbortAt::EXIT) {
    h.wait_run_end(100000);
    h.ticks(16);
    Log log = read_log(h);
    expect_idle_outputs(h);
    RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
    expect_prediction(h, log, p);
    return h.errors();
  }
  StopExpect stop;
  stop.cause = where == AbortAt::QUIESCE ? kCauseAbortQuiesce : kCauseAbort;
  stop.rh_req_rises = where == AbortAt::QUIESCE ? 0 : 1;
  stop.shifted = where != AbortAt::QUIESCE;
  stop.max_cycles = 100000;
  expect_stopped_run(h, stop);
  return h.errors();
}

// ABORT swept over the cycles around the clock takeover, so it meets the
// entry's last steps and the settle before the first shift: every run ends
// aborted, by the exit once the partition is clamped
int test_abort_entry_sweep(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(8, 1, 2, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  int errors = 0;
  for (int delay = 0; delay <= 24; ++delay) {
    int errors_before = h.errors();
    h.power_on_reset();
    configure(h, spec);
    start(h);
    if (!h.wait_for([&] { return h.clamp_en(); }, 2000, "clamp_en")) break;
    h.ticks(delay);
    uint64_t shifts = h.shifts_this_run;
    if (h.apb(true, kRegCtrl, kCtrlAbort).slverr) h.error("ABORT refused");
    StopExpect stop{kResultAborted, kCauseAbort};
    stop.shifted = shifts > 0;
    stop.max_cycles = 5000;
    expect_stopped_run(h, stop);
    if (h.errors() != errors_before)
      std::printf("failing case: ABORT %d cycles after clamp_en\n", delay);
  }
  errors += h.errors();
  return errors;
}

int test_abort_quiesce(const TestContext& t) { return run_abort(t, AbortAt::QUIESCE); }
int test_abort_shift(const TestContext& t) { return run_abort(t, AbortAt::SHIFT); }
int test_abort_launch_capture(const TestContext& t) {
  return run_abort(t, AbortAt::LAUNCH_CAPTURE);
}
int test_abort_capture(const TestContext& t) { return run_abort(t, AbortAt::CAPTURE); }
int test_abort_exit(const TestContext& t) { return run_abort(t, AbortAt::EXIT); }

int test_qdeny(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(8, 1, 2, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  h.qport[1].mode = QMode::DENY;
  h.qport[1].latency = 7;
  h.power_on_reset();
  configure(h, spec);
  start(h);
  h.wait_run_end(50000);
  h.ticks(16);
  Log log = read_log(h);
  expect_eq(h, "RESULT", result_code(log.result), kResultAborted);
  expect_eq(h, "CAUSE", log.cause, kCauseDeny);
  expect_eq(h, "clamp_en rises", h.clamp_rise_count, 0);
  expect_eq(h, "rh_req rises", h.rh_req_rise_count, 0);
  expect_eq(h, "shift pulses", h.shifts_this_run, 0);
  expect_idle_outputs(h);
  expect_eq(h, "port 1 QDENY released", h.qport[1].deny, 0);
  expect_error_pair(h, true);
  return h.errors();
}

int test_qch_timeout(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(8, 1, 2, t.seed);
  spec.wdog_qch = 200;
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  h.qport[1].mode = QMode::NO_ANSWER;
  h.power_on_reset();
  configure(h, spec);
  start(h);
  StopExpect stop{kResultBistFault, kCauseQchTimeout};
  stop.shifted = false;
  expect_stopped_run(h, stop);
  expect_eq(h, "clamp_en rises", h.clamp_rise_count, 1);
  return h.errors();
}

// Droop pause in mid-shift or across a reseed, data unchanged
enum class DroopAt { SHIFT, RESEED, CAPTURE, LAUNCH_CAPTURE, FLUSH };

int run_droop(const TestContext& t, DroopAt where) {
  std::mt19937_64 rng(t.seed);
  const int patterns = 3, length = 16;
  RunSpec spec = basic_spec(length, 2, patterns, t.seed);
  if (where == DroopAt::LAUNCH_CAPTURE) {
    // B pulses at 4, 6, 8 and 10, A at 10 to 13
    spec.records.resize(2);
    for (int i = 0; i < 2; ++i) {
      spec.records[size_t(i)].index = i;
      spec.records[size_t(i)].seed = rng() | 1;
      spec.records[size_t(i)].cap = CaptureCfg{4, 4, true, 6};
    }
  }
  make_records(spec, rng, where != DroopAt::LAUNCH_CAPTURE);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  bool ok = false;
  const uint64_t flush_first = uint64_t(2 * patterns * length);
  switch (where) {
    case DroopAt::SHIFT:
      ok = h.wait_for([&] { return h.shifts_this_run == 40; }, 20000, "mid-window shift");
      break;
    case DroopAt::RESEED:
      // At the last shift of interval 0, so that the pause is up before the
      // capture train ends and holds the slot boundary that reseeds
      ok = h.wait_for([&] { return h.shifts_this_run == uint64_t(patterns * length); }, 20000,
                      "last shift of interval 0");
      break;
    case DroopAt::CAPTURE:
      ok = h.wait_for([&] { return h.windows.size() == size_t(patterns) && h.capture_open; },
                      20000, "capture of the last window of interval 0");
      break;
    case DroopAt::LAUNCH_CAPTURE:
      ok = h.wait_for([&] { return h.windows.size() == 2 && h.capture_open; }, 20000,
                      "launch pulse");
      break;
    case DroopAt::FLUSH:
      ok = h.wait_for([&] { return h.shifts_this_run == flush_first + 4; }, 20000,
                      "shift of the flush window");
      break;
  }
  if (!ok) return h.errors();
  const size_t window_at_droop = h.windows.size();
  if (where == DroopAt::LAUNCH_CAPTURE && h.windows.back().pulses.size() != 1)
    h.error("the droop warning did not come between the launch and capture pulses");
  uint64_t shifts_at_droop = h.shifts_this_run;
  h.droop_warn = true;
  h.ticks(40);
  h.droop_warn = false;
  uint64_t release_cycle = h.cycle();
  uint64_t paused_shifts = h.shifts_this_run - shifts_at_droop;
  if (paused_shifts > 3) h.error("shifting did not pause on the droop warning");

  // DROOP.RESUME is 64 cycles, plus the synchronizer and the slot alignment
  h.wait_for([&] { return h.shifts_this_run > shifts_at_droop + paused_shifts; }, 1000,
             "shifting after the droop warning");
  uint64_t resume = h.last_shift_cycle - release_cycle;
  std::printf("first shift %llu cycles after the warning fell\n", (unsigned long long)resume);
  if (resume < 64 || resume > 64 + 12)
    h.error("shifting resumed " + std::to_string(resume) + " cycles after the warning fell");
  h.wait_run_end(100000);
  h.ticks(16);
  Log log = read_log(h);
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  expect_prediction(h, log, p);
  expect_eq(h, "model result", p.result, kResultPass);
  expect_idle_outputs(h);

  // A train under way completes, with every pulse of its setting
  if (where == DroopAt::LAUNCH_CAPTURE && h.windows.size() >= window_at_droop)
    expect_eq(h, "pulses of the train the warning met",
              h.windows[window_at_droop - 1].pulses.size(),
              capture_schedule(spec.records[0].cap, kScanEnK).size());
  return h.errors();
}

int test_droop_shift(const TestContext& t) { return run_droop(t, DroopAt::SHIFT); }
int test_droop_reseed(const TestContext& t) { return run_droop(t, DroopAt::RESEED); }
int test_droop_capture(const TestContext& t) { return run_droop(t, DroopAt::CAPTURE); }
int test_droop_launch_capture(const TestContext& t) {
  return run_droop(t, DroopAt::LAUNCH_CAPTURE);
}
int test_droop_flush(const TestContext& t) { return run_droop(t, DroopAt::FLUSH); }

// A droop pause longer than DROOP.LIMIT aborts the run through the exit
int test_droop_limit(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(16, 1, 6, t.seed);
  spec.droop = (200u << 16) | 16;
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  if (!h.wait_for([&] { return h.shifts_this_run == 30; }, 20000, "mid-window shift"))
    return h.errors();
  h.droop_warn = true;
  uint64_t droop_cycle = h.cycle();
  h.wait_for([&] { return h.rh_req(); }, 1000, "rh_req after a droop pause over the limit");
  uint64_t cycles = h.cycle() - droop_cycle;
  std::printf("droop warning to rh_req %llu cycles (LIMIT 200)\n", (unsigned long long)cycles);
  if (cycles < 200) h.error("run aborted before DROOP.LIMIT cycles of pause");
  if (cycles > 200 + 256) h.error("droop abort reached rh_req over 256 cycles after the limit");
  h.ticks(50);
  h.droop_warn = false;
  StopExpect stop{kResultAborted, kCauseDroop};
  stop.max_cycles = 20000;
  expect_stopped_run(h, stop);
  return h.errors();
}

// Random droop warnings during a run change only its timing
int test_droop_random(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(8 + int(rng() % 33), 1 + int(rng() % 3), 2 + int(rng() % 4), t.seed);
  spec.droop = 0x10000000u | uint32_t(1 + rng() % 64);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  int pulses = 0;
  while (!h.rh_req_rise_count && h.cycle() < 400000) {
    h.ticks(20 + int(rng() % 300));
    h.droop_warn = true;
    h.ticks(1 + int(rng() % 80));
    h.droop_warn = false;
    ++pulses;
  }
  std::printf("%d droop warnings\n", pulses);
  h.wait_run_end(100000);
  h.ticks(16);
  Log log = read_log(h);
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  expect_prediction(h, log, p);
  expect_eq(h, "model result", p.result, kResultPass);
  expect_idle_outputs(h);
  return h.errors();
}

// rst_n alone at a random point of a run, then a fresh run passes
int test_reset_rst_n_random(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(8 + int(rng() % 17), 1 + int(rng() % 2), 2 + int(rng() % 3), t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  uint64_t length = 2 * 4 * uint64_t(spec.cfg.shift_len) *
                    (spec.cfg.interval_last + 1) * (spec.cfg.pattern_last + 2);
  uint64_t delay = rng() % length;
  h.ticks(int(delay));
  std::printf("rst_n %llu cycles after START, rh_req %d clamp %d\n", (unsigned long long)delay,
              h.rh_req(), h.clamp_en());
  h.set_rst_n(false);
  h.ticks(1 + int(rng() % 4));
  h.set_rst_n(true);
  h.start_apb(false, kRegResult, 0);
  h.wait_for([&] { return h.apb_done(); }, 20, "APB read right after rst_n");
  expect_eq(h, "RESULT after rst_n", h.apb_last().rdata, 0);
  h.wait_for([&] { return !h.resetctl.ack && !h.resetctl.seen_req; }, 200, "reset controller idle");
  RunPrediction p = run_and_check(h, spec, false);
  expect_eq(h, "model result", p.result, kResultPass);
  return h.errors();
}

// ABORT at a random point: cause 18 before the ports accept, cause 1 in the
// windows, ignored once the exit has started
int test_abort_random(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(8 + int(rng() % 17), 1 + int(rng() % 2), 2 + int(rng() % 3), t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  for (auto& q : h.qport) q.latency = 1 + int(rng() % 60);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  uint64_t total_shifts = uint64_t(spec.cfg.shift_len) *
                          ((spec.cfg.interval_last + 1) * (spec.cfg.pattern_last + 1) + 1);
  switch (rng() % 4) {
    case 0:
      h.ticks(int(rng() % 30));
      break;
    case 1:
      h.wait_for([&] { return h.shifts_this_run >= total_shifts; }, 100000, "last shift");
      h.ticks(int(rng() % 40));
      break;
    default: {
      uint64_t target = 1 + rng() % total_shifts;
      h.wait_for([&] { return h.shifts_this_run >= target; }, 100000, "shift");
      h.ticks(int(rng() % 4));
      break;
    }
  }
  bool before_accept = h.qport[0].acceptn || h.qport[1].acceptn;
  bool clamped = h.clamp_en();
  bool exit_started = h.rh_req_rise_count > 0;
  bool near_exit = h.shifts_this_run + 2 * spec.cfg.shift_len >=
                   uint64_t(spec.cfg.shift_len) * ((spec.cfg.interval_last + 1) *
                                                       (spec.cfg.pattern_last + 1) + 1);
  uint64_t rh_count = h.rh_req_rise_count;
  h.write(kRegCtrl, kCtrlAbort);
  uint64_t abort_cycle = h.cycle();
  std::printf("ABORT at cycle %llu: before accept %d, clamped %d, exit started %d\n",
              (unsigned long long)abort_cycle, before_accept, clamped, exit_started);
  if (clamped && !exit_started) {
    h.wait_for([&] { return h.rh_req_rise_count > rh_count; }, 1000, "rh_req after ABORT");
    long long cycles = (long long)(h.rh_req_rise_cycle - abort_cycle);
    metric("abort_to_rh_req_cycles", cycles);
    if (cycles > 256) h.error("abort to rh_req over 256 cycles");
  }
  h.wait_run_end(100000);
  h.ticks(16);
  Log log = read_log(h);
  expect_idle_outputs(h);
  uint32_t result = result_code(log.result);
  if (exit_started) {
    expect_eq(h, "RESULT after ABORT in the exit", result, kResultPass);
  } else if (before_accept) {
    expect_eq(h, "RESULT", result, kResultAborted);
    expect_eq(h, "CAUSE", log.cause, kCauseAbortQuiesce);
  } else if (clamped && !near_exit) {
    expect_eq(h, "RESULT", result, kResultAborted);
    expect_eq(h, "CAUSE", log.cause, kCauseAbort);
  } else if (!(result == kResultAborted || result == kResultPass)) {
    h.error("RESULT " + std::to_string(result) + " after an ABORT at a phase boundary");
  }
  return h.errors();
}

// A reset controller that never releases the partition reset: logged, and the
// exit goes on to its end
int test_rh_ack_stuck(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(8, 1, 2, t.seed);
  spec.wdog_reset = 300;
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  h.resetctl.mode = ResetMode::NEVER_RELEASE;
  h.reset_release_limit = 300;
  h.power_on_reset();
  configure(h, spec);
  start(h);
  h.wait_run_end(50000);
  h.ticks(16);
  Log log = read_log(h);
  expect_eq(h, "RESULT", result_code(log.result), kResultBistFault);
  expect_eq(h, "CAUSE", log.cause, kCauseResetTimeout);
  expect_eq(h, "SIG_LO", log.sig_lo, uint32_t(spec.records[0].signature));
  expect_eq(h, "SIG_HI", log.sig_hi, uint32_t(spec.records[0].signature >> 32));
  expect_idle_outputs(h);
  expect_error_pair(h, true);
  return h.errors();
}

// A port that never wakes is logged as a Q-channel timeout at the end
int test_qch_wake_timeout(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(8, 1, 2, t.seed);
  spec.wdog_qch = 300;
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  h.qport[0].mode = QMode::NO_WAKE;
  h.power_on_reset();
  configure(h, spec);
  start(h);
  h.wait_run_end(50000);
  h.ticks(16);
  Log log = read_log(h);
  expect_eq(h, "RESULT", result_code(log.result), kResultBistFault);
  expect_eq(h, "CAUSE", log.cause, kCauseQchTimeout);
  expect_eq(h, "CLASS_LO", class_code(log.class_lo, 0), kResultPass);
  if (!h.handoff_done) h.error("reset handoff did not complete");
  expect_eq(h, "q_reqn after the run", h.q_reqn(), (1u << kNumQPorts) - 1);
  expect_eq(h, "clamp_en after the run", h.clamp_en(), 0);
  expect_error_pair(h, true);
  return h.errors();
}

// Capture rules read again from the specification, to cross-check the model's
// schedule that the harness compares each window against
int independent_schedule_errors(Harness& h) {
  auto round_even = [](int edge) { return (edge + 1) & ~1; };
  int mismatches = 0;
  for (int k = 2; k <= 3; ++k)
    for (int a = 1; a <= 4; ++a)
      for (int b = 1; b <= 4; ++b)
        for (int order = 0; order < 2; ++order)
          for (int stagger = 0; stagger <= 6; ++stagger) {
            CaptureCfg cap{a, b, bool(order), stagger};
            int first = order ? round_even(k + 1) : k + 1;
            int first_a = order ? first + stagger : first;
            int first_b = order ? first : round_even(first + stagger);
            int last = std::max(first_a + a - 1, first_b + 2 * (b - 1));
            std::vector<CapturePulse> mine;
            for (int edge = 0; edge <= last; ++edge) {
              bool pulse_a = edge >= first_a && edge < first_a + a;
              bool pulse_b =
                  edge >= first_b && (edge - first_b) % 2 == 0 && edge <= first_b + 2 * (b - 1);
              if (pulse_a || pulse_b) mine.push_back(CapturePulse{edge, pulse_a, pulse_b});
            }
            auto model = capture_schedule(cap, k);
            bool same = model.size() == mine.size() &&
                        capture_distance(cap, 0, k) == round_even(last + k + 1);
            for (size_t n = 0; same && n < mine.size(); ++n)
              same = model[n].offset == mine[n].offset && model[n].pulse_a == mine[n].pulse_a &&
                     model[n].pulse_b == mine[n].pulse_b;
            if (!same) ++mismatches;
          }
  if (mismatches)
    h.error(std::to_string(mismatches) + " capture settings where the model's schedule differs");
  return mismatches;
}

// Every legal capture setting, each window's pulses and next shift against
// the capture rules, the worst overhead against 16 cycles
int test_capture_sweep(const TestContext& t) {
  std::vector<CaptureCfg> settings;
  for (int a = 1; a <= 4; ++a)
    for (int b = 1; b <= 4; ++b)
      for (int order = 0; order < 2; ++order)
        for (int stagger = 0; stagger <= 6; ++stagger)
          settings.push_back(CaptureCfg{a, b, bool(order), stagger});
  int worst = -1, worst_k2_case = -1;
  int errors = 0;
  // Four patterns per interval leave the 12 reads of the next record room
  // within the interval at L = 3, so no window waits for a record and every
  // capture window shows its setting's schedule
  const int patterns = 4;
  for (size_t first = 0; first < settings.size(); first += 16) {
    std::mt19937_64 rng(t.seed + first);
    int intervals = int(std::min<size_t>(16, settings.size() - first));
    RunSpec spec = basic_spec(3, intervals, patterns, t.seed + first);
    spec.records.resize(intervals);
    for (int i = 0; i < intervals; ++i) {
      spec.records[i].index = i;
      spec.records[i].seed = rng() | 1;
      spec.records[i].cap = settings[first + i];
    }
    make_records(spec, rng, false);
    Harness h(t.argc, t.argv, t.seed + first, faulty(spec));
    if (first == 0) independent_schedule_errors(h);
    run_and_check(h, spec);
    expect_shift_span(h, spec);
    for (size_t w = 0; w < h.windows.size(); ++w) {
      int overhead = h.windows[w].next_shift_offset - 4;
      worst = std::max(worst, overhead);
      const CaptureCfg& cap = spec.records[w / size_t(patterns)].cap;
      if (cap.pulses_a == 1 && cap.pulses_b == 4 && !cap.b_first && cap.stagger == 6)
        worst_k2_case = overhead;
    }
    if (h.max_overhead > 16) h.error("capture overhead over 16 cycles");
    errors += h.errors();
  }
  std::printf("capture overhead worst over all settings %d, one A, stagger 6, four B: %d\n", worst,
              worst_k2_case);
  metric("capture_overhead_worst_cycles", worst);
  metric("capture_overhead_1a_s6_4b_cycles", worst_k2_case);
  if (worst > 16 || worst < 0) ++errors;
  return errors;
}

// rst_n alone in mid-run, then an access and a start right after it
int test_reset_rst_n(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(20, 1, 8, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  if (!h.wait_for([&] { return h.shifts_this_run == 50; }, 20000, "mid-run shift")) return 1;
  h.set_rst_n(false);
  h.ticks(3);
  h.resetctl = ResetControllerModel{};
  h.set_rst_n(true);

  // The first access waits for the controller
  h.start_apb(false, kRegRun, 0);
  h.wait_for([&] { return h.apb_done(); }, 20, "APB read right after rst_n");
  ApbResult first = h.apb_last();
  expect_eq(h, "RUN after rst_n", first.rdata, 0x00C8FF0F);
  expect_eq(h, "slverr after rst_n", first.slverr, 0);
  expect_eq(h, "RESULT after rst_n", h.read(kRegResult), 0);
  expect_eq(h, "STATUS after rst_n", h.read(kRegStatus) & 0x3FFFF, 0);

  // A fresh run passes
  RunPrediction p = run_and_check(h, spec, false);
  expect_eq(h, "model result", p.result, kResultPass);
  return h.errors();
}

// A start in the first cycle after rst_n ends
int test_reset_rst_n_start(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(10, 1, 4, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  // RUN keeps its reset value, so the image holds 16 records
  spec.records.resize(16);
  for (int i = 0; i < 16; ++i) {
    spec.records[i].index = i;
    spec.records[i].seed = rng() | 1;
  }
  load_image(h, spec);
  h.power_on_reset();
  h.set_rst_n(false);
  h.ticks(2);
  h.set_rst_n(true);
  h.begin_run();
  h.start_apb(true, kRegCtrl, kCtrlStart);
  h.wait_for([&] { return h.apb_done(); }, 20, "START right after rst_n");
  expect_eq(h, "START slverr", h.apb_last().slverr, 0);
  h.wait_for([&] { return h.q_reqn() == 0; }, 50, "q_reqn low after START");
  // Abort this default-length run and check its class
  h.wait_for([&] { return h.shifts_this_run > 10; }, 5000, "shifting");
  h.write(kRegCtrl, kCtrlAbort);
  h.wait_run_end(20000);
  expect_eq(h, "RESULT", result_code(h.read(kRegResult)), kResultAborted);
  return h.errors();
}

int test_reset_rst_b_n(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(20, 1, 8, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  if (!h.wait_for([&] { return h.shifts_this_run == 50; }, 20000, "mid-run shift")) return 1;
  h.set_rst_b_n(false);
  h.ticks(6);
  uint64_t reset_cycle = h.cycle();
  h.set_rst_b_n(true);
  h.start_apb(false, kRegId, 0);
  h.wait_for([&] { return h.apb_done(); }, 20, "APB read right after rst_b_n");
  expect_eq(h, "ID after rst_b_n", h.apb_last().rdata, 0x55564C42);
  h.wait_for([&] { return h.rh_req_rise_count > 0; }, 1000, "rh_req after a lost clk_b phase");
  std::printf("rst_b_n to rh_req %llu cycles\n",
              (unsigned long long)(h.rh_req_rise_cycle - reset_cycle + 6));
  StopExpect stop{kResultBistFault, kCauseClkBLost, kCauseClkBLost};
  expect_stopped_run(h, stop);
  return h.errors();
}

// rst_b_n with no run active is logged, blocks starts, and no handoff is asked
int test_reset_rst_b_n_idle(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(6, 1, 2, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  h.power_on_reset();
  h.ticks(20);
  h.set_rst_b_n(false);
  h.ticks(8);
  h.set_rst_b_n(true);
  h.start_apb(false, kRegStatus, 0);
  h.wait_for([&] { return h.apb_done(); }, 20, "APB read right after rst_b_n");
  h.ticks(20);
  Log log = read_log(h);
  expect_eq(h, "RESULT", result_code(log.result), kResultBistFault);
  expect_eq(h, "CAUSE", log.cause, kCauseClkBLost);
  expect_eq(h, "STATUS.START_BLOCKED", (log.status >> 17) & 1, 1);
  expect_eq(h, "rh_req rises", h.rh_req_rise_count, 0);
  expect_eq(h, "clamp_en rises", h.clamp_rise_count, 0);
  expect_error_pair(h, true);
  configure(h, spec);
  if (h.write(kRegCtrl, kCtrlStart)) h.error("START accepted with a BIST fault logged");
  if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
  expect_error_pair(h, false);
  expect_eq(h, "RESULT right after LOG_CLEAR", h.read(kRegResult), 0);
  RunPrediction p = run_and_check(h, spec, false);
  expect_eq(h, "model result", p.result, kResultPass);
  return h.errors();
}

int test_reset_trst_n(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(20, 1, 8, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  if (!h.wait_for([&] { return h.shifts_this_run == 50; }, 20000, "mid-run shift")) return 1;
  h.set_trst_n(false);
  h.ticks(40);
  h.set_trst_n(true);
  h.start_apb(false, kRegStatus, 0);
  h.wait_for([&] { return h.apb_done(); }, 20, "APB read right after trst_n");
  expect_eq(h, "STATUS.RUN_ACTIVE after trst_n", (h.apb_last().rdata >> 2) & 1, 1);
  h.wait_run_end(100000);
  h.ticks(16);
  Log log = read_log(h);
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  expect_prediction(h, log, p);
  expect_eq(h, "model result", p.result, kResultPass);
  expect_idle_outputs(h);
  return h.errors();
}

int test_apb_refusal(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(12, 1, 8, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  h.power_on_reset();
  auto refused = [&](const char* what, bool write, uint32_t addr, uint32_t data,
                     uint32_t pprot = 1, uint32_t pstrb = 0xF) {
    ApbResult result = h.apb(write, addr, data, pprot, pstrb);
    if (!result.slverr) h.error(std::string(what) + " accepted");
  };

  // Access rules while unowned and idle
  refused("write without pprot[0]", true, kRegMode, 4, 0);
  refused("write with a partial strobe", true, kRegMode, 4, 1, 0x3);
  refused("SHIFT_LEN 0", true, kRegRun, 0x0000FF0F);
  refused("SHIFT_LEN 201", true, kRegRun, 0x00C9FF0F);
  refused("STAGGER 7", true, kRegCapture, 7u << 5);
  refused("DROOP.LIMIT 0", true, kRegDroop, 0x40);
  refused("WDOG_QCH 0", true, kRegWdogQch, 0);
  refused("WDOG_OTP 0", true, kRegWdogOtp, 0);
  refused("WDOG_RESET 0", true, kRegWdogReset, 0);
  refused("WDOG_PROGRESS 0", true, kRegWdogProgress, 0);
  refused("CTRL with two bits", true, kRegCtrl, kCtrlStart | kCtrlLogClear);
  refused("write to ID", true, kRegId, 0);
  refused("write to RESULT", true, kRegResult, 0);
  refused("write to unmapped", true, 0x18C, 0);
  refused("read of unmapped", false, 0x034, 0);
  expect_eq(h, "OWNER after refused writes", h.read(kRegStatus) & 3, 0);
  expect_eq(h, "MODE unchanged", h.read(kRegMode), 0);

  // Ownership resets the configuration
  if (!h.write(kRegRun, 0x00080103)) h.error("RUN write refused");
  expect_eq(h, "OWNER", h.read(kRegStatus) & 3, 1);
  if (!h.write(kRegCtrl, kCtrlRelease)) h.error("RELEASE refused");
  expect_eq(h, "OWNER after RELEASE", h.read(kRegStatus) & 3, 0);
  expect_eq(h, "RUN kept after RELEASE", h.read(kRegRun), 0x00080103);
  if (!h.write(kRegMode, 0)) h.error("MODE write refused");
  expect_eq(h, "RUN back to reset when ownership is taken", h.read(kRegRun), 0x00C8FF0F);
  if (h.write(kRegCtrl, kCtrlAbort) == false) h.error("ABORT with no run refused");

  // Run lock
  configure(h, spec);
  start(h);
  h.ticks(30);
  refused("MODE write during the run", true, kRegMode, 0);
  refused("RUN write during the run", true, kRegRun, run_register(spec.cfg));
  refused("LOG_CLEAR during the run", true, kRegCtrl, kCtrlLogClear);
  refused("START during the run", true, kRegCtrl, kCtrlStart);
  refused("RELEASE during the run", true, kRegCtrl, kCtrlRelease);
  h.wait_run_end(50000);
  Log log = read_log(h);
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  expect_prediction(h, log, p);
  refused("START with the log not clear", true, kRegCtrl, kCtrlStart);
  if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
  expect_eq(h, "RESULT after LOG_CLEAR", h.read(kRegResult), 0);
  RunPrediction again = run_and_check(h, spec, false);
  expect_eq(h, "model result", again.result, kResultPass);
  return h.errors();
}

// A fault active only in the first attempt of interval 1 passes on retry
int test_retry_intermittent(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int patterns = 4;
  RunSpec spec = basic_spec(16, 3, patterns, t.seed);
  spec.cfg.retry_limit = 2;
  make_records(spec, rng);
  pick_intermittent_fault(spec, rng, 1, patterns, 2 * patterns - 1);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  RunPrediction p = run_and_check(h, spec);
  expect_eq(h, "model result", p.result, kResultIntermittent);

  // The retry reads record 1 again, and record 2 for the boundary window
  for (int i = 0; i < 3; ++i)
    for (uint32_t word = 0; word < kRecordWords; ++word)
      expect_eq(h, ("reads of record " + std::to_string(i)).c_str(),
                h.otp.reads_of[kRecordBase + kRecordStride * i + word], i == 0 ? 1 : 2);
  expect_eq(h, "header reads", h.otp.reads_of[0], 1);
  return h.errors();
}

// A fault in every attempt is a fail after the retries
int test_retry_fail(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(12, 3, 3, t.seed);
  spec.cfg.retry_limit = 1;
  spec.cfg.stop_on_fail = true;
  make_records(spec, rng);
  for (int attempt = 0; attempt < 64; ++attempt) {
    Fault fault{Fault::Kind(rng() % 2), int(rng() % kNumChains), int(rng() % 12), 0, 1 << 30};
    if (bit_of(spec.records[0].mask, fault.chain)) continue;
    spec.faults = {fault};
    if (predict(spec.cfg, spec.records, faulty(spec)).result == kResultFail) break;
  }
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  RunPrediction p = run_and_check(h, spec);
  expect_eq(h, "model result", p.result, kResultFail);
  return h.errors();
}

int test_otp_single_bit(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(12, 2, 3, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.otp.data_flip[0x11] = uint64_t(1) << (rng() % 64);  // record 0 seed
  h.otp.check_flip[0x22] = uint8_t(1u << (rng() % 8));  // record 1 signature
  h.otp.data_flip[0x0000] = uint64_t(1) << 63;          // header magic
  RunPrediction p = run_and_check(h, spec);
  expect_eq(h, "model result", p.result, kResultPass);
  uint32_t corrected = h.otp.reads_of[0x11] + h.otp.reads_of[0x22] + h.otp.reads_of[0x0000];
  uint32_t status = h.read(kRegOtpStatus);
  expect_eq(h, "OTP_STATUS corrected count", status & 0xFFFF, corrected);
  expect_eq(h, "OTP_STATUS.HEADER_OK", (status >> 16) & 1, 1);
  return h.errors();
}

// Uncorrectable errors in a prefetched record, found after every port accepted
int run_otp_uncorrectable(const TestContext& t, bool read_error) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(12, 2, 3, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  if (read_error)
    h.otp.read_error.insert(0x25);
  else
    h.otp.data_flip[0x25] = 0x0000010000000100ull;  // record 1 mask word, two bits
  h.power_on_reset();
  configure(h, spec);
  start(h);
  h.wait_for([&] { return h.rh_req(); }, 50000, "rh_req after an uncorrectable word");
  long long cycles = (long long)(h.rh_req_rise_cycle - h.otp.bad_response_cycle);
  std::printf("uncorrectable word to rh_req %lld cycles\n", cycles);
  metric("bist_fault_to_rh_req_cycles", cycles);
  if (!h.otp.bad_response_cycle || cycles > 256) h.error("BIST fault to rh_req over 256 cycles");
  expect_stopped_run(h, StopExpect{kResultBistFault, kCauseOtpUncorrectable});
  return h.errors();
}

int test_otp_double_bit(const TestContext& t) { return run_otp_uncorrectable(t, false); }
int test_otp_read_error(const TestContext& t) { return run_otp_uncorrectable(t, true); }

int test_otp_no_answer(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(12, 2, 3, t.seed);
  spec.wdog_otp = 100;
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  for (uint32_t word = 0; word < 11; ++word) h.otp.silent.insert(0x20 + word);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  expect_stopped_run(h, StopExpect{kResultBistFault, kCauseOtpTimeout});
  return h.errors();
}

// A reset acknowledge that never comes leaves the partition safe
int test_rh_ack_never(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(8, 1, 2, t.seed);
  spec.wdog_reset = 300;
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  h.resetctl.mode = ResetMode::NEVER_ACK;
  h.power_on_reset();
  configure(h, spec);
  start(h);
  if (!h.wait_for([&] { return h.rh_req(); }, 50000, "rh_req")) return h.errors();
  h.ticks(1000);
  uint64_t shifts = h.shifts;
  uint64_t pulse_a = h.last_pulse_a_cycle, pulse_b = h.last_pulse_b_cycle;
  h.ticks(2000);
  expect_eq(h, "rh_req held", h.rh_req(), 1);
  expect_eq(h, "clamp_en held", h.clamp_en(), 1);
  expect_eq(h, "q_reqn held low", h.q_reqn(), 0);
  expect_eq(h, "scan_en", h.scan_en(), 0);
  expect_eq(h, "shifts in the safe state", h.shifts - shifts, 0);
  expect_eq(h, "part_clk_a pulses in the safe state", h.last_pulse_a_cycle, pulse_a);
  expect_eq(h, "part_clk_b pulses in the safe state", h.last_pulse_b_cycle, pulse_b);
  expect_error_pair(h, true);
  uint32_t cause = h.read(kRegCause);
  expect_eq(h, "CAUSE.RESET_TIMEOUT", (cause >> 6) & 1, 1);
  uint32_t result = result_code(h.read(kRegResult));
  std::printf("RESULT in the safe state %u\n", result);
  if (result != kResultBistFault && result != kResultRunning)
    h.error("RESULT neither BIST fault nor running in the safe state");
  return h.errors();
}

// A slow-to-rise or slow-to-fall flop caught by launch-on-capture pulses
int test_transition_fault(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(16, 1, 12, t.seed);
  spec.records.resize(1);
  spec.records[0].index = 0;
  spec.records[0].seed = rng() | 1;
  spec.records[0].cap = CaptureCfg{3, 2, false, 1};
  make_records(spec, rng, false);
  int found = kResultNone;
  for (int attempt = 0; attempt < 200 && found != kResultFail; ++attempt) {
    Fault fault{rng() & 1 ? Fault::SLOW_RISE : Fault::SLOW_FALL, int(rng() % 256), int(rng() % 16),
                0, 1 << 30};
    if (bit_of(spec.records[0].mask, fault.chain)) continue;
    spec.faults = {fault};
    found = predict(spec.cfg, spec.records, faulty(spec)).result;
  }
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  RunPrediction p = run_and_check(h, spec);
  expect_eq(h, "model result", p.result, kResultFail);
  return h.errors();
}

// A failing interval without STOP_ON_FAIL, the run goes on to the end
int test_fail_continue(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int patterns = 4;
  RunSpec spec = basic_spec(12, 3, patterns, t.seed);
  make_records(spec, rng);
  for (int attempt = 0; attempt < 64; ++attempt) {
    Fault fault{Fault::Kind(rng() % 2), int(rng() % kNumChains), int(rng() % 12), 0, patterns - 1};
    if (bit_of(spec.records[0].mask, fault.chain)) continue;
    spec.faults = {fault};
    if (predict(spec.cfg, spec.records, faulty(spec)).result == kResultFail) break;
  }
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  RunPrediction p = run_and_check(h, spec);
  expect_eq(h, "model result", p.result, kResultFail);
  expect_eq(h, "model class of interval 2", p.interval_class[2], kResultPass);
  expect_shift_span(h, spec);
  return h.errors();
}

// A slow OTP still keeps the run at full speed once records are prefetched
int test_otp_slow(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(64, 3, 4, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.otp.latency = 40;
  RunPrediction p = run_and_check(h, spec);
  expect_eq(h, "model result", p.result, kResultPass);
  expect_shift_span(h, spec);
  return h.errors();
}

// P = 1 with the default capture (d = 8): the retry order reaches the
// sequencer after the next window has already committed its record
int run_retry_intermittent_p1(const TestContext& t, int length, int interval) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(length, 4, 1, t.seed);
  spec.cfg.retry_limit = 2;
  make_records(spec, rng, false);
  pick_intermittent_fault(spec, rng, interval, interval, interval);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  RunPrediction p = run_and_check(h, spec);
  expect_eq(h, "model result", p.result, kResultIntermittent);
  return h.errors();
}

int test_retry_intermittent_p1(const TestContext& t) {
  return run_retry_intermittent_p1(t, 16, 0);
}

// The shortest windows there are, one shift each, with the retry in each of
// the first three intervals
int test_retry_intermittent_p1_l1(const TestContext& t) {
  int errors = 0;
  for (int interval = 0; interval < 3; ++interval) {
    std::printf("--- retry of interval %d\n", interval);
    int failed = run_retry_intermittent_p1(t, 1, interval);
    if (failed) std::printf("failing case: retry of interval %d\n", interval);
    errors += failed;
  }
  return errors;
}

// rst_b_n held from power-on, so the clk_b phase is never seen, then a run:
// the takeover cannot complete and the run ends as a BIST fault
int test_reset_rst_b_n_held(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(8, 1, 2, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  h.set_rst_n(false);
  h.set_rst_b_n(true);
  h.set_rst_b_n(false);
  h.set_trst_n(false);
  h.ticks(4);
  h.set_trst_n(true);
  h.set_rst_n(true);
  h.ticks(40);
  configure(h, spec);
  start(h);
  StopExpect stop{kResultBistFault, kCauseClkBLost, kCauseClkBLost};
  stop.shifted = false;
  expect_stopped_run(h, stop);
  return h.errors();
}

// Constrained-random setup shared by the stress families

struct StressSetup {
  RunSpec spec;
  int otp_latency = 2;
  std::vector<int> q_latency = std::vector<int>(kNumQPorts, 3);
  int reset_latency = 6;
  std::map<uint32_t, uint64_t> data_flip;
  std::map<uint32_t, uint8_t> check_flip;
  // The compare latency is the block's own, so the boundary capture before a
  // retry may run or not: both predictions are kept
  RunPrediction after_capture, before_capture;
};

RunPrediction predict_retry_timing(const RunSpec& spec, bool after_boundary_capture) {
  RunConfig cfg = spec.cfg;
  cfg.retry_after_boundary_capture = after_boundary_capture;
  return predict(cfg, spec.records, faulty(spec));
}

// Capture range for an X source or a fault: whole run, or a short stretch
void random_capture_range(std::mt19937_64& rng, int captures, int patterns, int& first, int& last) {
  if (rng() % 3 == 0) {
    first = 0;
    last = 1 << 30;
    return;
  }
  first = int(rng() % uint64_t(captures + patterns));
  last = first + int(rng() % uint64_t(patterns + 1));
}

StressSetup random_setup(std::mt19937_64& rng, uint64_t seed) {
  StressSetup s;
  int length = 1 + int(rng() % 40);
  int intervals = 1 + int(rng() % 4);
  int patterns = 1 + int(rng() % 6);
  s.spec = basic_spec(length, intervals, patterns, seed);
  RunSpec& spec = s.spec;
  spec.cfg.retry_limit = int(rng() % 4);
  spec.cfg.stop_on_fail = rng() & 1;
  int captures = intervals * patterns;

  // X map
  int x_count = int(rng() % 4);
  for (int n = 0; n < x_count; ++n) {
    XSource x{int(rng() % kNumChains), int(rng() % uint64_t(length)), 0, 0};
    random_capture_range(rng, captures, patterns, x.first_capture, x.last_capture);
    spec.part.xs.push_back(x);
  }

  // Faults, some of them active in a few captures only
  int fault_pick = int(rng() % 10);
  int fault_count = fault_pick < 3 ? 0 : fault_pick < 8 ? 1 : 2;
  for (int n = 0; n < fault_count; ++n) {
    Fault fault{Fault::Kind(rng() % 4), int(rng() % kNumChains), int(rng() % uint64_t(length)), 0,
                0};
    random_capture_range(rng, captures, patterns, fault.first_capture, fault.last_capture);
    spec.faults.push_back(fault);
  }

  // Records, then masks that cover the X chains of the good run and of both
  // retry timings of the faulty run
  spec.records.resize(intervals);
  for (int i = 0; i < intervals; ++i) {
    spec.records[i].index = i;
    spec.records[i].cap = random_capture(rng);
    spec.records[i].seed = rng() | 1;
  }
  std::vector<Bits512> extra(intervals, Bits512{});
  for (auto& mask : extra)
    for (int n = int(rng() % 6); n > 0; --n) set_bit(mask, int(rng() % kNumChains), true);
  std::vector<Bits512> cover = x_masks(spec.cfg, spec.records, spec.part);
  for (int round = 0; round < 8; ++round) {
    for (int i = 0; i < intervals; ++i)
      for (int n = 0; n < kChainWords; ++n)
        spec.records[i].mask[n] = cover[i][n] | extra[i][n];
    good_signatures(spec.cfg, spec.records, spec.part);
    s.after_capture = predict_retry_timing(spec, true);
    s.before_capture = predict_retry_timing(spec, false);
    if (!s.after_capture.x_reached_misr && !s.before_capture.x_reached_misr) break;
    for (const RunPrediction* p : {&s.after_capture, &s.before_capture})
      for (int i = 0; i < intervals; ++i)
        for (int n = 0; n < kChainWords; ++n) cover[i][n] |= p->x_chains_per_interval[i][n];
  }

  // Environment
  s.otp_latency = 1 + int(rng() % 40);
  for (auto& latency : s.q_latency) latency = 1 + int(rng() % 60);
  s.reset_latency = 1 + int(rng() % 60);
  if (rng() % 3 == 0) {
    for (int n = 1 + int(rng() % 3); n > 0; --n) {
      uint32_t addr = 0;
      if (rng() % 4) {
        int record = int(rng() % uint64_t(intervals));
        addr = kRecordBase + kRecordStride * record + uint32_t(rng() % kRecordWords);
      }
      if (s.data_flip.count(addr) || s.check_flip.count(addr)) continue;
      if (rng() % 4)
        s.data_flip[addr] = uint64_t(1) << (rng() % 64);
      else
        s.check_flip[addr] = uint8_t(1u << (rng() % 8));
    }
  }
  return s;
}

void print_setup(const StressSetup& s) {
  const RunSpec& spec = s.spec;
  std::string q_latencies;
  for (int latency : s.q_latency) q_latencies += " " + std::to_string(latency);
  std::printf("L %d I %d P %d retry %d stop_on_fail %d otp %d q%s rh_ack %d droop 0x%08x\n",
              spec.cfg.shift_len, spec.cfg.interval_last + 1, spec.cfg.pattern_last + 1,
              spec.cfg.retry_limit, int(spec.cfg.stop_on_fail), s.otp_latency, q_latencies.c_str(),
              s.reset_latency, spec.droop);
  for (auto& record : spec.records)
    std::printf("record %d: A %d B %d b_first %d stagger %d\n", record.index, record.cap.pulses_a,
                record.cap.pulses_b, int(record.cap.b_first), record.cap.stagger);
  for (auto& x : spec.part.xs)
    std::printf("X chain %d flop %d captures %d..%d\n", x.chain, x.flop, x.first_capture,
                x.last_capture);
  for (auto& fault : spec.faults)
    std::printf("fault kind %d chain %d flop %d captures %d..%d\n", int(fault.kind), fault.chain,
                fault.flop, fault.first_capture, fault.last_capture);
  for (auto& flip : s.data_flip)
    std::printf("OTP 0x%04x data flip 0x%016llx\n", flip.first, (unsigned long long)flip.second);
  for (auto& flip : s.check_flip)
    std::printf("OTP 0x%04x check flip 0x%02x\n", flip.first, flip.second);
  const RunPrediction& p = s.after_capture;
  std::printf("model: RESULT %d CAUSE 0x%x CLASS 0x%08x RETRIES 0x%x windows %d (other timing "
              "RESULT %d windows %d)\n",
              p.result, p.cause, p.class_lo, p.retries_reg, p.windows, s.before_capture.result,
              s.before_capture.windows);
}

void apply_environment(Harness& h, const StressSetup& s) {
  load_image(h, s.spec);
  h.otp.latency = s.otp_latency;
  h.otp.data_flip = s.data_flip;
  h.otp.check_flip = s.check_flip;
  for (int port = 0; port < kNumQPorts; ++port) h.qport[port].latency = s.q_latency[port];
  h.resetctl.latency = s.reset_latency;
}

bool log_matches(const Log& log, const RunPrediction& p) {
  bool error = p.result != kResultPass && p.result != kResultComplete;
  return result_code(log.result) == uint32_t(p.result) && result_error(log.result) == error &&
         log.cause == p.cause && log.class_lo == p.class_lo && log.class_hi == p.class_hi &&
         log.retries == p.retries_reg && log.sig_lo == uint32_t(p.last_signature) &&
         log.sig_hi == uint32_t(p.last_signature >> 32) &&
         ((log.status >> 16) & 1) == uint32_t(error);
}

// Whole log against the model, under either retry timing
void expect_stress_prediction(Harness& h, const Log& log, const StressSetup& s) {
  if (!log_matches(log, s.after_capture) && log_matches(log, s.before_capture))
    expect_prediction(h, log, s.before_capture);
  else
    expect_prediction(h, log, s.after_capture);
}

// Corrected single-bit errors in every word the OTP answered
void expect_otp_status(Harness& h, const StressSetup& s) {
  uint32_t corrected = 0;
  for (auto& flip : s.data_flip) corrected += h.otp.reads_of[flip.first];
  for (auto& flip : s.check_flip) corrected += h.otp.reads_of[flip.first];
  uint32_t status = h.read(kRegOtpStatus);
  expect_eq(h, "OTP_STATUS corrected count", status & 0xFFFF, corrected);
  expect_eq(h, "OTP_STATUS.HEADER_OK", (status >> 16) & 1, 1);
}

// A random legal run with faults, X sources, slow answers, corrected OTP
// errors and droop pauses, checked against the model
int test_stress_random(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  StressSetup s = random_setup(rng, t.seed);
  RunSpec& spec = s.spec;
  bool droop = rng() & 1;
  spec.droop = uint32_t(1024 + rng() % 3072) << 16 | uint32_t(1 + rng() % 100);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  print_setup(s);
  if (s.after_capture.x_reached_misr || s.before_capture.x_reached_misr)
    h.error("test setup lets an X reach the MISR");

  // Full speed is owed only without pauses and retries, and with records read
  // well inside one interval
  bool retried = s.after_capture.retries_reg || s.before_capture.retries_reg;
  int patterns = spec.cfg.pattern_last + 1;
  bool otp_keeps_up = patterns * 4 * spec.cfg.shift_len >= 11 * (s.otp_latency + 4) + 64;
  h.strict_timing = !droop && !retried && otp_keeps_up;

  apply_environment(h, s);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  int pulses = 0;
  if (droop) {
    while (!h.rh_req_rise_count && h.cycle() < 400000) {
      h.ticks(20 + int(rng() % 600));
      h.droop_warn = true;
      h.ticks(1 + int(rng() % 100));
      h.droop_warn = false;
      ++pulses;
    }
  }
  std::printf("%d droop warnings, strict timing %d\n", pulses, int(h.strict_timing));
  h.wait_run_end(400000);
  h.ticks(16);
  Log log = read_log(h);
  expect_stress_prediction(h, log, s);
  expect_otp_status(h, s);
  expect_idle_outputs(h);
  if (!h.handoff_done && h.rh_req_rise_count) h.error("reset handoff did not complete");
  expect_eq(h, "rh_req rises", h.rh_req_rise_count, 1);
  // A stop on fail comes after the compare, whose latency is the block's own,
  // so only full runs have a fixed shift count
  int full_windows = (spec.cfg.interval_last + 1) * patterns + 1;
  uint64_t model_shifts = uint64_t(s.after_capture.windows) * spec.cfg.shift_len;
  if (h.strict_timing && s.after_capture.windows == full_windows) expect_shift_span(h, spec);
  if (h.shifts_this_run < model_shifts) h.error("fewer shift pulses than the model's windows");
  return h.errors();
}

// What an event that must abort leaves in the log
void expect_aborted_log(Harness& h, const Log& log, const StressSetup& s, uint32_t cause_bit) {
  expect_eq(h, "RESULT", result_code(log.result), kResultAborted);
  expect_eq(h, "RESULT.ERROR", (log.result >> 4) & 1, 1);
  expect_eq(h, "STATUS.ERROR", (log.status >> 16) & 1, 1);
  expect_error_pair(h, true);
  if (!(log.cause & cause_bit)) h.error("CAUSE lacks the abort cause");
  uint32_t allowed = cause_bit | s.after_capture.cause | s.before_capture.cause;
  if (log.cause & ~allowed) {
    char text[120];
    std::snprintf(text, sizeof text, "CAUSE 0x%x has bits the run cannot have raised", log.cause);
    h.error(text);
  }

  // Intervals already decided keep the model's class, retries never exceed it
  int intervals = s.spec.cfg.interval_last + 1;
  for (int i = 0; i < intervals; ++i) {
    int seen = int(class_code(i < kClassSlots ? log.class_lo : log.class_hi, i));
    int model_a = s.after_capture.interval_class[i], model_b = s.before_capture.interval_class[i];
    if (seen != kResultNone && seen != kResultAborted && seen != model_a && seen != model_b)
      h.error("class of interval " + std::to_string(i) + " is " + std::to_string(seen) +
              ", not one the model allows");
    int retries = int(log.retries >> (2 * i)) & 3;
    if (retries > std::max(s.after_capture.retries[i], s.before_capture.retries[i]))
      h.error("RETRIES of interval " + std::to_string(i) + " above the model's");
  }
  uint64_t sig = uint64_t(log.sig_hi) << 32 | log.sig_lo;
  bool known = sig == 0;
  for (const RunPrediction* p : {&s.after_capture, &s.before_capture})
    for (auto& attempts : p->attempt_signatures)
      for (uint64_t value : attempts) known = known || value == sig;
  if (!known) h.error("SIG_HI:SIG_LO is no signature the run compared");
}

// ABORT or a droop pause over DROOP.LIMIT at a random point of a random run
int test_stress_abort(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  StressSetup s = random_setup(rng, t.seed);
  RunSpec& spec = s.spec;
  bool droop_event = rng() & 1;
  uint32_t limit = 16 + uint32_t(rng() % 400);
  if (droop_event) spec.droop = limit << 16 | uint32_t(1 + rng() % 64);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  print_setup(s);
  if (s.after_capture.x_reached_misr || s.before_capture.x_reached_misr)
    h.error("test setup lets an X reach the MISR");
  h.strict_timing = false;
  apply_environment(h, s);
  h.power_on_reset();
  configure(h, spec);
  start(h);

  // Last port accept as the ports drive it, and the clamp that follows it
  uint64_t accept_cycle = 0, clamp_cycle = 0;
  auto track = [&] {
    if (!accept_cycle && !h.qport[0].acceptn && !h.qport[1].acceptn) accept_cycle = h.cycle();
    if (!clamp_cycle && h.clamp_en()) clamp_cycle = h.cycle();
  };
  uint64_t total_shifts = uint64_t(spec.cfg.shift_len) *
                          uint64_t(std::min(s.after_capture.windows, s.before_capture.windows));
  int phase = droop_event ? 1 + int(rng() % 3) : int(rng() % 4);
  switch (phase) {
    case 0:
      for (int n = int(rng() % 80); n > 0; --n) {
        h.tick();
        track();
      }
      break;
    case 3:
      h.wait_for([&] { track(); return h.shifts_this_run >= total_shifts; }, 400000, "last shift");
      for (int n = int(rng() % 80); n > 0; --n) h.tick();
      break;
    default: {
      uint64_t target = 1 + rng() % total_shifts;
      h.wait_for([&] { track(); return h.shifts_this_run >= target; }, 400000, "shift");
      for (int n = int(rng() % 4); n > 0; --n) h.tick();
      break;
    }
  }
  track();
  bool exit_started = h.rh_req_rise_count > 0;
  uint64_t shifts = h.shifts_this_run;
  uint64_t event_cycle = 0;
  if (droop_event) {
    h.droop_warn = true;
    event_cycle = h.cycle();
  } else {
    h.write(kRegCtrl, kCtrlAbort);
    event_cycle = h.cycle();
    track();
  }
  std::printf("%s at cycle %llu after %llu of %llu shifts, accept at %llu, clamp at %llu, exit "
              "started %d\n",
              droop_event ? "droop" : "ABORT", (unsigned long long)event_cycle,
              (unsigned long long)shifts, (unsigned long long)total_shifts,
              (unsigned long long)accept_cycle, (unsigned long long)clamp_cycle,
              int(exit_started));

  // Which outcome the specification fixes
  bool in_windows = !exit_started && shifts + 3 <= total_shifts;
  bool before_accept = !accept_cycle || accept_cycle > event_cycle;
  // clamp_en high before the ABORT means the block had seen every accept
  bool clamped = clamp_cycle && clamp_cycle < event_cycle;
  bool after_accept = (accept_cycle && accept_cycle + 4 <= event_cycle) || clamped;
  if (droop_event) {
    before_accept = false;
    after_accept = true;
    in_windows = in_windows && shifts > 0;
  }
  if (droop_event) {
    h.wait_for([&] { return h.rh_req_rise_count > 0; }, limit + 400000, "rh_req");
    h.ticks(int(rng() % 100));
    h.droop_warn = false;
  }
  h.wait_run_end(400000);
  h.ticks(16);
  Log log = read_log(h);
  expect_idle_outputs(h);
  if (h.rh_req_rise_count > 1) h.error("rh_req rose more than once");
  uint32_t cause_bit = droop_event ? kCauseDroop : before_accept ? kCauseAbortQuiesce : kCauseAbort;
  bool aborted = result_code(log.result) == kResultAborted;
  if (exit_started) {
    expect_stress_prediction(h, log, s);
    return h.errors();
  }
  if (!droop_event && !before_accept && !after_accept)
    cause_bit = log.cause & kCauseAbortQuiesce ? kCauseAbortQuiesce : kCauseAbort;
  if (!in_windows && (after_accept || droop_event) && !aborted) {
    // Near the end of the windows the run may finish first
    expect_stress_prediction(h, log, s);
    return h.errors();
  }
  expect_aborted_log(h, log, s, cause_bit);
  if (cause_bit == kCauseAbortQuiesce) {
    expect_eq(h, "clamp_en rises", h.clamp_rise_count, 0);
    expect_eq(h, "rh_req rises", h.rh_req_rise_count, 0);
    return h.errors();
  }
  expect_eq(h, "rh_req rises", h.rh_req_rise_count, 1);
  if (h.shifts_this_run && !h.handoff_done) h.error("reset handoff did not complete");
  long long cycles = (long long)(h.rh_req_rise_cycle - event_cycle);
  std::printf("event to rh_req %lld cycles\n", cycles);
  if (droop_event) {
    if (cycles < (long long)limit) h.error("run aborted before DROOP.LIMIT cycles of pause");
    // Synchronizer and the slot or capture train under way, then the bound
    if (cycles > (long long)limit + 3 + 24 + 256)
      h.error("droop abort reached rh_req over 256 cycles after the limit");
  } else if (cycles > 256) {
    h.error("abort to rh_req over 256 cycles");
  }
  return h.errors();
}

// ABORT swept over the cycles after the first flush of a run whose last
// interval mismatches once and is retried: the retried windows are still to
// come, so every offset must end aborted
int test_abort_retry_gap(const TestContext& t) {
  int not_aborted = 0;
  for (int offset = 0; offset <= 40; ++offset) {
    std::mt19937_64 rng(t.seed);
    const int patterns = 2, intervals = 2, length = 8;
    RunSpec spec = basic_spec(length, intervals, patterns, t.seed);
    spec.cfg.retry_limit = 1;
    make_records(spec, rng);
    bool found = false;
    for (int attempt = 0; attempt < 256 && !found; ++attempt) {
      Fault fault{Fault::Kind(rng() % 2), int(rng() % kNumChains), int(rng() % length),
                  (intervals - 1) * patterns, intervals * patterns - 1};
      if (bit_of(spec.records[intervals - 1].mask, fault.chain)) continue;
      spec.faults = {fault};
      found = predict(spec.cfg, spec.records, faulty(spec)).result == kResultIntermittent;
    }
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    if (!found) h.error("no fault found that the retry clears");
    h.strict_timing = false;
    load_image(h, spec);
    h.power_on_reset();
    configure(h, spec);
    start(h);
    uint64_t flush_shifts = uint64_t(intervals * patterns + 1) * length;
    h.wait_for([&] { return h.shifts_this_run >= flush_shifts; }, 400000, "flush last shift");
    h.ticks(offset);
    if (!h.write(kRegCtrl, kCtrlAbort)) h.error("ABORT refused");
    h.wait_run_end(400000);
    h.ticks(16);
    Log log = read_log(h);
    if (result_code(log.result) != kResultAborted) {
      std::printf("offset %d: RESULT %u CAUSE 0x%05x\n", offset, result_code(log.result),
                  log.cause);
      ++not_aborted;
    }
    if (h.errors()) ++not_aborted;
  }
  return not_aborted;
}

// LOG_CLEAR written back to back from the start of a failing run: the clear
// that is finally accepted must leave an empty log
int test_log_clear_end_race(const TestContext& t) {
  int wrong = 0;
  for (int delay = 0; delay < 4; ++delay) {
    std::mt19937_64 rng(t.seed);
    RunSpec spec = basic_spec(24, 1, 8, t.seed);
    make_records(spec, rng);
    for (int attempt = 0; attempt < 64; ++attempt) {
      Fault fault{Fault::Kind(rng() % 2), int(rng() % kNumChains), int(rng() % 24), 0, 1 << 30};
      if (bit_of(spec.records[0].mask, fault.chain)) continue;
      spec.faults = {fault};
      if (predict(spec.cfg, spec.records, faulty(spec)).result == kResultFail) break;
    }
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    load_image(h, spec);
    h.power_on_reset();
    configure(h, spec);
    start(h);
    h.ticks(delay);
    int refused = 0;
    while (h.apb(true, kRegCtrl, kCtrlLogClear).slverr && refused < 200000) ++refused;
    h.ticks(8);
    Log log = read_log(h);
    if (result_code(log.result) != kResultNone || log.cause != 0 || h.safe_err_p() ||
        !h.safe_err_n()) {
      std::printf("delay %d: RESULT %u CAUSE 0x%05x after the accepted clear\n", delay,
                  result_code(log.result), log.cause);
      ++wrong;
    }
    if (h.errors()) ++wrong;
  }
  return wrong;
}

// Stops and droop warnings at further points of a run

// ABORT now and check that rh_req follows within 256 cycles
void abort_now(Harness& h) {
  uint64_t rises = h.rh_req_rise_count;
  if (h.apb(true, kRegCtrl, kCtrlAbort).slverr) h.error("ABORT refused");
  uint64_t abort_cycle = h.cycle();
  if (!h.wait_for([&] { return h.rh_req_rise_count > rises; }, 1000, "rh_req after ABORT")) return;
  long long cycles = (long long)(h.rh_req_rise_cycle - abort_cycle);
  std::printf("abort to rh_req %lld cycles\n", cycles);
  metric("abort_to_rh_req_cycles", cycles);
  if (cycles > 256) h.error("abort to rh_req over 256 cycles");
}

// ABORT with the clamp up and before the first shift, so the exit runs
// without a window
int test_abort_takeover(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(12, 1, 4, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  begin(h, spec);
  if (!h.wait_for([&] { return h.clamp_en(); }, 2000, "clamp_en")) return h.errors();
  abort_now(h);
  StopExpect stop{kResultAborted, kCauseAbort};
  stop.shifted = false;
  expect_stopped_run(h, stop);
  expect_eq(h, "shift pulses", h.shifts_this_run, 0);
  return h.errors();
}

// ABORT while the first window waits for its record, with a read outstanding
int test_abort_record_wait(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(12, 1, 4, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  for (uint32_t word = 0; word < kRecordWords; ++word) h.otp.latency_of[kRecordBase + word] = 150;
  begin(h, spec);
  if (!h.wait_for([&] { return h.clamp_en(); }, 2000, "clamp_en")) return h.errors();
  h.ticks(200);
  if (h.shifts_this_run) h.error("the first window did not wait for its record");
  if (!h.otp.busy) h.error("no OTP read outstanding at the ABORT");
  abort_now(h);
  StopExpect stop{kResultAborted, kCauseAbort};
  stop.shifted = false;
  expect_stopped_run(h, stop);
  expect_eq(h, "shift pulses", h.shifts_this_run, 0);
  return h.errors();
}

// ABORT in the flush window, after the last capture
int test_abort_flush(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int length = 16, intervals = 2, patterns = 3;
  RunSpec spec = basic_spec(length, intervals, patterns, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  begin(h, spec);
  const uint64_t flush_first = uint64_t(intervals * patterns * length);
  if (!h.wait_for([&] { return h.shifts_this_run == flush_first + length / 2; }, 40000,
                  "shift of the flush window"))
    return h.errors();
  abort_now(h);
  Log log = expect_stopped_run(h, StopExpect{kResultAborted, kCauseAbort});
  if (h.shifts_this_run >= flush_first + length) h.error("the flush window ran to its end");
  expect_eq(h, "class of interval 0", class_code(log.class_lo, 0), kResultPass);
  uint32_t last = class_code(log.class_lo, 1);
  if (last != kResultNone && last != kResultAborted)
    h.error("interval 1 classed " + std::to_string(last) + " although its compare never came");
  return h.errors();
}

// ABORT during a droop pause shorter than DROOP.LIMIT: the exit does not
// wait for the resume, and the droop cause stays clear
int test_abort_droop_pause(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(16, 1, 6, t.seed);
  spec.droop = (4000u << 16) | 64;
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  begin(h, spec);
  if (!h.wait_for([&] { return h.shifts_this_run == 30; }, 20000, "mid-window shift"))
    return h.errors();
  h.droop_warn = true;
  h.ticks(100);
  uint64_t paused = h.shifts_this_run;
  h.ticks(20);
  expect_eq(h, "shifts in the droop pause", h.shifts_this_run, paused);
  abort_now(h);
  h.ticks(50);
  h.droop_warn = false;
  expect_stopped_run(h, StopExpect{kResultAborted, kCauseAbort});
  return h.errors();
}

// A droop warning before the windows and in the exit is ignored, even when
// it lasts longer than DROOP.LIMIT
int test_droop_outside_windows(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(16, 1, 4, t.seed);
  spec.droop = (100u << 16) | 16;
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  for (auto& q : h.qport) q.latency = 300;
  begin(h, spec);
  h.droop_warn = true;
  h.ticks(250);
  if (h.clamp_rise_count) h.error("the ports accepted while the warning was meant for the quiesce");
  h.droop_warn = false;
  if (!h.wait_for([&] { return h.rh_req(); }, 50000, "rh_req")) return h.errors();
  h.droop_warn = true;
  h.wait_run_end(50000);
  h.droop_warn = false;
  h.ticks(16);
  Log log = read_log(h);
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  expect_prediction(h, log, p);
  expect_eq(h, "model result", p.result, kResultPass);
  expect_shift_span(h, spec);
  expect_idle_outputs(h);
  if (!h.handoff_done) h.error("reset handoff did not complete");
  return h.errors();
}

// A mismatch found while a droop pause is in force: the retry starts after
// the resume, and its first shift loads pattern 0 of the interval again
int test_droop_retry(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int length = 16, patterns = 4;
  RunSpec spec = basic_spec(length, 2, patterns, t.seed);
  spec.cfg.retry_limit = 1;
  make_records(spec, rng);
  bool found = false;
  for (int attempt = 0; attempt < 64 && !found; ++attempt) {
    Fault fault{Fault::Kind(rng() % 2), int(rng() % kNumChains), int(rng() % length), 0,
                patterns - 1};
    if (bit_of(spec.records[0].mask, fault.chain)) continue;
    spec.faults = {fault};
    found = predict(spec.cfg, spec.records, faulty(spec)).result == kResultIntermittent;
  }
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  if (!found) h.error("test setup: no fault that the retry clears");
  h.strict_timing = false;
  h.record_shift_windows = true;
  begin(h, spec);

  // The boundary window's last shift unloads interval 0's last pattern
  const uint64_t unloaded = uint64_t((patterns + 1) * length);
  if (!h.wait_for([&] { return h.shifts_this_run == unloaded; }, 40000, "boundary window"))
    return h.errors();
  h.droop_warn = true;
  h.ticks(300);
  expect_eq(h, "shifts in the droop pause", h.shifts_this_run, unloaded);
  h.droop_warn = false;
  uint64_t release_cycle = h.cycle();
  size_t windows_before = h.shift_windows.size();
  if (h.wait_for([&] { return h.shifts_this_run > unloaded; }, 2000, "shift after the resume")) {
    uint64_t resume = h.last_shift_cycle - release_cycle;
    std::printf("first shift %llu cycles after the warning fell\n", (unsigned long long)resume);
    if (resume < 64) h.error("shifting resumed before DROOP.RESUME cycles");
    if (h.shift_windows.size() != windows_before + 1 ||
        h.shift_windows.back().first != phase_shift(spec.records[0].seed))
      h.error("the first window after the resume is not the retry of interval 0");
  }
  h.wait_run_end(100000);
  h.ticks(16);
  Log log = read_log(h);
  RunPrediction after = predict_retry_timing(spec, true);
  RunPrediction before = predict_retry_timing(spec, false);
  if (!log_matches(log, after) && !log_matches(log, before)) expect_prediction(h, log, after);
  expect_error_pair(h, true);
  expect_idle_outputs(h);
  return h.errors();
}

// ABORT swept across the cycle where a prefetched record word turns out to
// be uncorrectable. Accepted in the same cycle as the fault, both causes are
// logged and the run is aborted; taken after the fault, the ABORT meets the
// exit and is ignored. Some offset of the sweep must give each outcome.
int test_abort_bist_fault(const TestContext& t) {
  const uint32_t bad_word = 0x25;  // record 1, mask word 2
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(12, 2, 3, t.seed);
  make_records(spec, rng);
  uint64_t fault_cycle = 0;
  int errors = 0;
  {
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    h.otp.data_flip[bad_word] = 0x0000010000000100ull;
    begin(h, spec);
    expect_stopped_run(h, StopExpect{kResultBistFault, kCauseOtpUncorrectable});
    fault_cycle = h.otp.bad_response_cycle;
    if (!fault_cycle) h.error("the bad word was never read");
    errors += h.errors();
    if (!fault_cycle) return errors;
  }

  int both = 0, fault_only = 0;
  for (int offset = -12; offset <= 12; ++offset) {
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    h.otp.data_flip[bad_word] = 0x0000010000000100ull;
    begin(h, spec);

    // The write is taken at the edge two cycles after its setup phase starts
    uint64_t accept = fault_cycle + uint64_t(offset);
    if (!h.wait_for([&] { return h.cycle() + 2 >= accept; }, 100000, "the ABORT's setup phase"))
      return errors + h.errors();
    bool exit_started = h.rh_req_rise_count > 0;
    h.start_apb(true, kRegCtrl, kCtrlAbort);
    h.wait_for([&] { return h.apb_done(); }, 20, "ABORT write");
    if (h.apb_last().slverr) h.error("ABORT refused");
    // An earlier ABORT may stop the reads before the bad word
    if (h.otp.bad_response_cycle && h.otp.bad_response_cycle != fault_cycle)
      h.error("the bad word was answered in another cycle than in the run without ABORT");
    if (h.wait_for([&] { return h.rh_req_rise_count > 0; }, 1000, "rh_req")) {
      long long cycles = (long long)(h.rh_req_rise_cycle - std::min(accept, fault_cycle));
      if (cycles > 256) h.error("rh_req over 256 cycles after the ABORT or the fault");
    }

    h.wait_run_end(50000);
    uint32_t cause = h.read(kRegCause);
    bool aborted = cause & kCauseAbort;
    StopExpect stop{aborted ? kResultAborted : kResultBistFault,
                    aborted ? cause : kCauseOtpUncorrectable};
    stop.shifted = h.shifts_this_run > 0;
    Log log = expect_stopped_run(h, stop);
    if (log.cause & ~(kCauseAbort | kCauseOtpUncorrectable))
      h.error("CAUSE has bits that neither the ABORT nor the bad word raise");
    if (aborted && exit_started) h.error("an ABORT in the exit was logged");
    std::printf("ABORT taken %+d cycles from the bad word: RESULT %u CAUSE 0x%05x\n", offset,
                result_code(log.result), log.cause);
    both += log.cause == (kCauseAbort | kCauseOtpUncorrectable);
    fault_only += log.cause == kCauseOtpUncorrectable;
    if (h.errors()) std::printf("failing case: offset %+d\n", offset);
    errors += h.errors();
  }
  std::printf("%d offsets logged both causes, %d the fault alone\n", both, fault_only);
  if (!both) {
    std::printf("ERROR no offset logged the ABORT and the fault together\n");
    ++errors;
  }
  if (!fault_only) {
    std::printf("ERROR no offset logged the fault alone\n");
    ++errors;
  }
  return errors;
}

// ABORT while a quiesce cancelled by a deny is still waking the ports. It is
// ignored, so the run keeps the deny alone, and no second quiesce, clamp or
// handoff follows.
int test_abort_cancel(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(8, 1, 2, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.qport[1].mode = QMode::DENY;
  h.qport[1].latency = 5;
  begin(h, spec);
  if (!h.wait_for([&] { return h.qport[1].deny; }, 200, "q_deny")) return h.errors();
  for (auto& q : h.qport) q.latency = 60;
  if (!h.wait_for([&] { return h.q_reqn() != 0; }, 5000, "q_reqn rising in the cancel"))
    return h.errors();
  h.ticks(10);
  expect_eq(h, "STATUS.RUN_ACTIVE in the cancel", (h.read(kRegStatus) >> 2) & 1, 1);
  expect_eq(h, "RESULT in the cancel", result_code(h.read(kRegResult)), kResultRunning);
  if (h.apb(true, kRegCtrl, kCtrlAbort).slverr) h.error("ABORT refused");
  StopExpect stop{kResultAborted, kCauseDeny};
  stop.rh_req_rises = 0;
  stop.shifted = false;
  expect_stopped_run(h, stop);
  expect_eq(h, "quiesce requests", h.quiesce_count, 1);
  return h.errors();
}

// A droop warning raised in the entry and still high when the windows
// begin holds the first shift, and one held for DROOP.LIMIT aborts the run
// before any shift
int test_droop_entry(const TestContext& t) {
  int errors = 0;
  for (int over_limit = 0; over_limit < 2; ++over_limit) {
    std::mt19937_64 rng(t.seed);
    RunSpec spec = basic_spec(16, 1, 4, t.seed);
    spec.droop = (over_limit ? 300u : 4000u) << 16 | 64;
    make_records(spec, rng);
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    h.strict_timing = false;
    begin(h, spec);
    if (!h.wait_for([&] { return h.q_reqn() == 0; }, 200, "q_reqn low")) return errors + h.errors();
    h.droop_warn = true;
    std::printf("--- warning %s DROOP.LIMIT\n", over_limit ? "over" : "under");
    if (over_limit) {
      h.wait_for([&] { return h.rh_req(); }, 2000, "rh_req after a pause over the limit");
      h.droop_warn = false;
      StopExpect stop{kResultAborted, kCauseDroop};
      stop.shifted = false;
      expect_stopped_run(h, stop);
      expect_eq(h, "shift pulses", h.shifts_this_run, 0);
    } else {
      h.ticks(200);
      expect_eq(h, "shifts with the warning up from the entry", h.shifts_this_run, 0);
      if (!h.clamp_en()) h.error("the entry had not ended under the warning");
      h.droop_warn = false;
      uint64_t release_cycle = h.cycle();
      if (h.wait_for([&] { return h.shifts_this_run > 0; }, 1000, "first shift")) {
        uint64_t resume = h.last_shift_cycle - release_cycle;
        std::printf("first shift %llu cycles after the warning fell\n", (unsigned long long)resume);
        if (resume < 64) h.error("the first shift came before DROOP.RESUME cycles");
      }
      h.wait_run_end(50000);
      h.ticks(16);
      RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
      expect_prediction(h, read_log(h), p);
      expect_eq(h, "model result", p.result, kResultPass);
      expect_idle_outputs(h);
    }
    if (h.errors())
      std::printf("failing case: warning %s the limit\n", over_limit ? "over" : "under");
    errors += h.errors();
  }
  return errors;
}

// Causes that the ports can raise

// A sequencer whose slot timer never reaches a slot boundary makes no more
// progress, and the progress watchdog at its minimum of 64 cycles expires.
// No legal configuration can stall a fault-free run that long, so the stall
// is injected by holding a bit of the slot phase.
int test_progress_timeout(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(8, 1, 4, t.seed);
  spec.wdog_progress = 64;
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  begin(h, spec);
  if (!h.wait_for([&] { return h.shifts_this_run >= 12; }, 20000, "twelve shifts")) return h.errors();
  const std::string phase = "top.uvl_top.u_seq.slot_phase_q";
  if (!h.hold_bit(phase, 0, true)) h.error("could not hold " + phase);
  const uint64_t stall = h.cycle();
  if (!h.wait_for([&] { return h.rh_req(); }, 2000, "rh_req after the stall")) return h.errors();
  const uint64_t to_request = h.cycle() - stall;
  std::printf("rh_req %llu cycles after the stall\n", (unsigned long long)to_request);
  if (to_request < 64) h.error("rh_req came before the progress watchdog could expire");
  if (to_request > 64 + 256) h.error("rh_req more than 256 cycles after the progress timeout");
  h.release_bits();

  StopExpect stop{kResultBistFault, kCauseProgressTimeout};
  stop.cause_mask = kCauseProgressTimeout;
  expect_stopped_run(h, stop);
  return h.errors();
}

// A bad header, read while the ports answer, cancels the quiesce
int test_otp_bad_header(const TestContext& t) {
  const char* names[] = {"magic", "version", "record count"};
  int errors = 0;
  for (int variant = 0; variant < 3; ++variant) {
    std::mt19937_64 rng(t.seed + uint64_t(variant));
    RunSpec spec = basic_spec(8, 2, 2, t.seed);
    make_records(spec, rng);
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    load_image(h, spec);
    uint64_t header = header_word(2);
    if (variant == 0) header ^= uint64_t(1) << 40;
    if (variant == 1) header = (header & ~(uint64_t(0xFF) << 24)) | uint64_t(3) << 24;
    if (variant == 2) header = header_word(1);
    h.otp.image.put(0, header);
    OtpScan scan = scan_image(h.otp.image, spec.cfg);
    std::printf("--- bad %s, header 0x%016llx\n", names[variant], (unsigned long long)header);
    expect_eq(h, "model cause", scan.cause, kCauseBadHeader);
    for (auto& q : h.qport) q.latency = 300;
    h.power_on_reset();
    configure(h, spec);
    start(h);
    StopExpect stop{kResultBistFault, scan.cause};
    stop.rh_req_rises = 0;
    stop.shifted = false;
    Log log = expect_stopped_run(h, stop);
    expect_eq(h, "OTP_STATUS.HEADER_OK", (log.otp_status >> 16) & 1, 0);
    expect_eq(h, "record reads", h.otp.reads_of[kRecordBase + 1], 0);
    if (h.errors()) std::printf("failing case: bad %s\n", names[variant]);
    errors += h.errors();
  }
  return errors;
}

// A bad record prefetched during the run is a BIST fault when it is read
int run_bad_record(const TestContext& t, bool wrong_index) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(12, 3, 3, t.seed);
  make_records(spec, rng);
  if (wrong_index)
    spec.records[2].index = 1;
  else
    spec.records[2].cap.stagger = 7;
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  OtpScan scan = scan_image(h.otp.image, spec.cfg);
  expect_eq(h, "model bad record", uint64_t(scan.bad_record), 2);
  expect_eq(h, "model cause", scan.cause, wrong_index ? kCauseRecordIndex : kCauseBadRecordField);
  h.strict_timing = false;
  h.power_on_reset();
  configure(h, spec);
  start(h);
  expect_stopped_run(h, StopExpect{kResultBistFault, scan.cause});
  expect_eq(h, "reads of the bad record's word 0", h.otp.reads_of[kRecordBase + 2 * kRecordStride],
            1);
  return h.errors();
}

int test_record_stagger7(const TestContext& t) { return run_bad_record(t, false); }
int test_record_index(const TestContext& t) { return run_bad_record(t, true); }

// Resets in the middle of traffic

// An APB transfer whose access phase meets rst_n waits and completes once
// the controller runs
int test_reset_apb_meets_rst_n(const TestContext& t) {
  Harness h(t.argc, t.argv, t.seed, PartitionConfig{8});
  h.power_on_reset();
  if (!h.write(kRegRun, 0x00080103)) h.error("RUN write refused");

  h.start_apb(false, kRegRun, 0);
  h.tick();
  h.set_rst_n(false);
  h.ticks(3);
  if (h.apb_done()) h.error("the read completed while the controller was in reset");
  h.set_rst_n(true);
  h.wait_for([&] { return h.apb_done(); }, 20, "read across rst_n");
  ApbResult read = h.apb_last();
  expect_eq(h, "RUN read across rst_n", read.rdata, 0x00C8FF0F);
  expect_eq(h, "PSLVERR of the read", read.slverr, 0);
  if (read.wait_cycles < 3) h.error("the read did not wait through the reset");

  h.start_apb(true, kRegMode, 4);
  h.tick();
  h.set_rst_n(false);
  h.ticks(2);
  if (h.apb_done()) h.error("the write completed while the controller was in reset");
  h.set_rst_n(true);
  h.wait_for([&] { return h.apb_done(); }, 20, "write across rst_n");
  expect_eq(h, "PSLVERR of the write", h.apb_last().slverr, 0);
  expect_eq(h, "MODE after the write across rst_n", h.read(kRegMode), 4);
  expect_eq(h, "OWNER after the write across rst_n", h.read(kRegStatus) & 3, 1);
  expect_error_pair(h, false);
  return h.errors();
}

// APB traffic goes on without wait states while trst_n or rst_b_n alone is
// asserted and in the first cycle after each
int test_reset_apb_traffic(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  Harness h(t.argc, t.argv, t.seed, PartitionConfig{8});
  h.power_on_reset();
  h.ticks(20);
  uint32_t last = 0x10000040;
  auto traffic = [&](const std::string& what, int count) {
    for (int n = 0; n < count; ++n) {
      uint32_t value = 0x10000000u | uint32_t(1 + rng() % 0xFFF);
      ApbResult write = h.apb(true, kRegDroop, value);
      ApbResult read = h.apb(false, kRegDroop, 0);
      if (write.slverr || write.wait_cycles) h.error("DROOP write " + what + " refused or waited");
      if (read.wait_cycles) h.error("DROOP read " + what + " waited");
      expect_eq(h, ("DROOP read " + what).c_str(), read.rdata, value);
      last = value;
    }
  };
  auto first_read = [&](const std::string& what) {
    h.start_apb(false, kRegDroop, 0);
    h.wait_for([&] { return h.apb_done(); }, 20, "read right after the reset");
    expect_eq(h, ("DROOP read in the first cycle after " + what).c_str(), h.apb_last().rdata, last);
    expect_eq(h, ("wait states in the first cycle after " + what).c_str(),
              uint64_t(h.apb_last().wait_cycles), 0);
  };

  h.set_trst_n(false);
  traffic("with trst_n asserted", 8);
  h.set_trst_n(true);
  first_read("trst_n");
  expect_eq(h, "RESULT after trst_n", h.read(kRegResult), 0);

  h.set_rst_b_n(false);
  traffic("with rst_b_n asserted", 8);
  h.set_rst_b_n(true);
  first_read("rst_b_n");
  h.ticks(20);

  // Once the toggle was seen, its loss with no run active is logged only
  Log log = read_log(h);
  expect_eq(h, "RESULT", result_code(log.result), kResultBistFault);
  expect_eq(h, "CAUSE", log.cause, kCauseClkBLost);
  expect_eq(h, "rh_req rises", h.rh_req_rise_count, 0);
  expect_error_pair(h, true);
  return h.errors();
}

// rst_n while an OTP read is outstanding, then the next run configured from
// the first cycle after it
int test_reset_rst_n_otp(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(10, 1, 4, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.otp.latency = 60;
  begin(h, spec);
  if (!h.wait_for([&] { return h.otp.busy && h.otp.reads >= 3; }, 2000, "record read"))
    return h.errors();
  h.ticks(20);
  h.set_rst_n(false);
  h.ticks(2);
  h.set_rst_n(true);
  h.start_apb(true, kRegMode, mode_register(spec.cfg));
  h.wait_for([&] { return h.apb_done(); }, 20, "MODE write right after rst_n");
  expect_eq(h, "PSLVERR of the first write", h.apb_last().slverr, 0);
  h.wait_for([&] { return !h.resetctl.ack && !h.resetctl.seen_req; }, 200, "reset controller idle");
  h.otp.latency = 2;
  RunPrediction p = run_and_check(h, spec, false);
  expect_eq(h, "model result", p.result, kResultPass);
  return h.errors();
}

const bool registered = register_tests({
    {"registers", test_registers},
    {"bist_l200", test_bist_l200},
    {"bist_full", test_bist_full},
    {"bist_short", test_bist_short},
    {"bist_random", test_bist_random},
    {"partition_fault", test_partition_fault},
    {"transition_fault", test_transition_fault},
    {"fail_continue", test_fail_continue},
    {"otp_slow", test_otp_slow},
    {"multi_interval_xmask", test_multi_interval_xmask},
    {"abort_quiesce", test_abort_quiesce},
    {"abort_entry_sweep", test_abort_entry_sweep},
    {"abort_shift", test_abort_shift},
    {"abort_launch_capture", test_abort_launch_capture},
    {"abort_capture", test_abort_capture},
    {"abort_exit", test_abort_exit},
    {"qdeny", test_qdeny},
    {"qch_timeout", test_qch_timeout},
    {"droop_shift", test_droop_shift},
    {"droop_reseed", test_droop_reseed},
    {"droop_capture", test_droop_capture},
    {"droop_launch_capture", test_droop_launch_capture},
    {"droop_flush", test_droop_flush},
    {"droop_limit", test_droop_limit},
    {"droop_random", test_droop_random},
    {"reset_rst_n_random", test_reset_rst_n_random},
    {"abort_random", test_abort_random},
    {"capture_sweep", test_capture_sweep},
    {"reset_rst_n", test_reset_rst_n},
    {"reset_rst_n_start", test_reset_rst_n_start},
    {"reset_rst_b_n", test_reset_rst_b_n},
    {"reset_rst_b_n_idle", test_reset_rst_b_n_idle},
    {"reset_trst_n", test_reset_trst_n},
    {"apb_refusal", test_apb_refusal},
    {"abort_retry_gap", test_abort_retry_gap},
    {"log_clear_end_race", test_log_clear_end_race},
    {"retry_intermittent", test_retry_intermittent},
    {"retry_intermittent_p1", test_retry_intermittent_p1},
    {"retry_intermittent_p1_l1", test_retry_intermittent_p1_l1},
    {"reset_rst_b_n_held", test_reset_rst_b_n_held},
    {"retry_fail", test_retry_fail},
    {"otp_single_bit", test_otp_single_bit},
    {"otp_double_bit", test_otp_double_bit},
    {"otp_read_error", test_otp_read_error},
    {"otp_no_answer", test_otp_no_answer},
    {"rh_ack_never", test_rh_ack_never},
    {"rh_ack_stuck", test_rh_ack_stuck},
    {"qch_wake_timeout", test_qch_wake_timeout},
    {"stress_random", test_stress_random},
    {"stress_abort", test_stress_abort},
    {"abort_takeover", test_abort_takeover},
    {"abort_record_wait", test_abort_record_wait},
    {"abort_flush", test_abort_flush},
    {"abort_droop_pause", test_abort_droop_pause},
    {"abort_bist_fault", test_abort_bist_fault},
    {"abort_cancel", test_abort_cancel},
    {"droop_entry", test_droop_entry},
    {"droop_outside_windows", test_droop_outside_windows},
    {"droop_retry", test_droop_retry},
    {"progress_timeout", test_progress_timeout},
    {"otp_bad_header", test_otp_bad_header},
    {"record_stagger7", test_record_stagger7},
    {"record_index", test_record_index},
    {"reset_apb_meets_rst_n", test_reset_apb_meets_rst_n},
    {"reset_apb_traffic", test_reset_apb_traffic},
    {"reset_rst_n_otp", test_reset_rst_n_otp},
});

}  // namespace

std::map<std::string, TestFunction>& test_registry() {
  static std::map<std::string, TestFunction> tests;
  return tests;
}

bool register_tests(std::initializer_list<std::pair<const char*, TestFunction>> tests) {
  for (auto& entry : tests) test_registry()[entry.first] = entry.second;
  return true;
}

// The TAP tests keep their own table in tests_tap.cpp
int run_tap_test(const std::string& name, int argc, char** argv, uint64_t seed, bool& found);

int run_test(const std::string& name, int argc, char** argv, uint64_t seed) {
  // A numbered variant such as bist_random_s3 runs bist_random
  std::string base = name;
  size_t cut = name.rfind("_s");
  if (!test_registry().count(base) && cut != std::string::npos) base = name.substr(0, cut);
  auto found = test_registry().find(base);
  if (found == test_registry().end()) {
    bool tap_found = false;
    int tap_errors = run_tap_test(name, argc, argv, seed, tap_found);
    if (tap_found) return tap_errors;
    std::printf("unknown test %s\n", name.c_str());
    return 1;
  }
  return found->second(TestContext{argc, argv, seed, base});
}

}  // namespace uvl
