// Top-level tests of deterministic top-up intervals
#include <algorithm>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>

#include "tester.h"
#include "tests.h"

namespace uvl {

std::vector<TestCube> add_topup(RunSpec& spec, int interval, int patterns, int channels, int care_bits,
                                std::mt19937_64& rng) {
  if (spec.records.empty()) make_records(spec, rng, true, 0);
  std::vector<TestCube> cubes;
  for (int p = 0; p < patterns; ++p) cubes.push_back(random_cube(spec.cfg.shift_len, care_bits, rng));
  TopupSolution solution = solve_topup(spec.cfg, cubes, rng(), channels);
  if (!solution.left_out.empty())
    std::printf("interval %d: %zu cubes left out by the solver\n", interval, solution.left_out.size());
  apply_topup(spec.records[size_t(interval)], solution);
  place_tables(spec.records);
  make_records(spec, rng, true, 0);
  return solution.encoded;
}

void check_cubes(Harness& h, const RunSpec& spec, int interval, const std::vector<TestCube>& cubes) {
  const int patterns = spec.cfg.pattern_last + 1;
  for (size_t p = 0; p < cubes.size(); ++p)
    if (!cubes[p].bits.empty()) h.cubes[interval * patterns + int(p)] = cubes[p];
}

namespace {

// A fault on a random flop over the given windows that makes the interval
// fail, searched against the records as they stand
void pick_failing_fault(RunSpec& spec, std::mt19937_64& rng, int interval, int first, int last,
                        int attempts) {
  for (int attempt = 0; attempt < attempts; ++attempt) {
    spec.faults = {Fault{Fault::Kind(rng() % 2), int(rng() % kNumChains), int(rng() % spec.cfg.shift_len),
                         first, last}};
    if (predict(spec.cfg, spec.records, faulty(spec)).interval_class[size_t(interval)] == kResultFail) break;
  }
}

void print_topup(const RunSpec& spec) {
  for (const IntervalRecord& record : spec.records) {
    if (!record.topup()) continue;
    std::printf("interval %d: D %d, C %d, stream at 0x%04x, %d words\n", record.index, record.topup_patterns,
                record.topup_channels, record.stream_addr, stream_length(record));
  }
}

// Care bits, STREAM_STATUS and the stream reads at the end of a run
void expect_topup_end(Harness& h, const RunSpec& spec, const RunPrediction& p, bool complete = true) {
  int windows = 0;
  for (int pattern : p.capture_patterns) windows += h.cubes.count(pattern) ? 1 : 0;
  std::printf("care bits checked: %lld in %d capture windows, %d missed\n", h.cube_bits_checked,
              h.cube_windows_checked, h.cube_bits_missed);
  if (complete) {
    expect_eq(h, "capture windows with their care bits checked", uint64_t(h.cube_windows_checked), uint64_t(windows));
    expect_eq(h, "STREAM_STATUS after the run", h.read(kRegStreamStatus), p.stream_status);
  }
  for (const IntervalRecord& record : spec.records) {
    if (!record.topup()) continue;
    if (h.otp.reads_of[kRecordBase + kRecordStride * uint32_t(record.index) + kRecordWordTopup] == 0 && complete)
      h.error("word 12 of record " + std::to_string(record.index) + " was never read");
    for (int n = 0; n < stream_length(record) && complete; ++n)
      if (!h.otp.reads_of[record.stream_addr + uint32_t(n)])
        h.error("stream word " + std::to_string(n) + " of interval " + std::to_string(record.index) + " never read");
  }
}

// A complete run against the model, with the care bits of every cube given
// to the harness checked at the captures
RunPrediction topup_run(Harness& h, RunSpec& spec, bool power_on = true, uint64_t max_cycles = 400000) {
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  h.capture_patterns = p.capture_patterns;
  load_image(h, spec);
  if (power_on) h.power_on_reset();
  configure(h, spec);
  start(h);
  h.wait_run_end(max_cycles);
  h.ticks(16);
  Log log = read_log(h);
  expect_prediction(h, log, p);
  expect_idle_outputs(h);
  if (!h.handoff_done && h.rh_req_rise_count) h.error("reset handoff did not complete");
  expect_topup_end(h, spec, p);
  return p;
}

void abort_run(Harness& h) {
  uint64_t rises = h.rh_req_rise_count;
  if (h.apb(true, kRegCtrl, kCtrlAbort).slverr) h.error("ABORT refused");
  uint64_t abort_cycle = h.cycle();
  if (!h.wait_for([&] { return h.rh_req_rise_count > rises; }, 1000, "rh_req after ABORT")) return;
  if (h.rh_req_rise_cycle - abort_cycle > 256) h.error("abort to rh_req over 256 cycles");
}

// Windows whose shifts did not follow each other every 4 cycles
int windows_with_waits(const Harness& h) {
  int waited = 0;
  for (const ShiftWindow& window : h.shift_windows)
    if (window.last_shift_cycle - window.first_shift_cycle > uint64_t(4 * (window.shifts - 1))) ++waited;
  return waited;
}

// Tests

// Pseudo-random intervals around a top-up one
int test_topup_mixed(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(16, 3, 4, t.seed);
  make_records(spec, rng, true, 0);
  auto cubes = add_topup(spec, 1, 2, 0, 24, rng);
  print_topup(spec);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  check_cubes(h, spec, 1, cubes);
  RunPrediction p = topup_run(h, spec);
  expect_eq(h, "image version", (h.otp.image.word(0) >> 24) & 0xFF, kHeaderVersionTopup);
  expect_eq(h, "model result", p.result, kResultPass);
  expect_shift_span(h, spec);
  return h.errors();
}

// One interval of D deterministic patterns at a given C and L
int run_topup_shape(const TestContext& t, int length, int patterns, int deterministic, int channels, int care_bits) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(length, 2, patterns, t.seed);
  make_records(spec, rng, true, 0);
  auto cubes = add_topup(spec, 0, deterministic, channels, care_bits, rng);
  print_topup(spec);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  if (channels) expect_eq(h, "C of the record", spec.records[0].topup_channels, channels);
  check_cubes(h, spec, 0, cubes);
  RunPrediction p = topup_run(h, spec);
  expect_eq(h, "model result", p.result, kResultPass);
  return h.errors();
}

int test_topup_c1(const TestContext& t) { return run_topup_shape(t, 16, 3, 2, 1, 20); }
int test_topup_c2(const TestContext& t) { return run_topup_shape(t, 16, 3, 2, 2, 30); }
int test_topup_c4(const TestContext& t) { return run_topup_shape(t, 16, 3, 2, 4, 40); }
int test_topup_c8(const TestContext& t) { return run_topup_shape(t, 16, 3, 2, 8, 60); }
int test_topup_d1(const TestContext& t) { return run_topup_shape(t, 16, 4, 1, 0, 30); }
int test_topup_dp(const TestContext& t) { return run_topup_shape(t, 16, 4, 4, 0, 30); }
int test_topup_short_shift(const TestContext& t) { return run_topup_shape(t, 3, 4, 4, 0, 6); }
// 3 * 10 * 1 = 30 bits, so the only word is partial
int test_topup_c1_partial(const TestContext& t) { return run_topup_shape(t, 10, 4, 3, 1, 10); }

// A stuck-at fault that only the top-up pattern detects
int test_topup_partition_fault(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int patterns = 3, length = 16;
  RunSpec spec = basic_spec(length, 2, patterns, t.seed);
  make_records(spec, rng, false, 0);
  RunSpec chosen;
  bool found = false;
  for (int attempt = 0; attempt < 400 && !found; ++attempt) {
    Fault fault{rng() & 1 ? Fault::STUCK1 : Fault::STUCK0, int(rng() % 256), int(rng() % length), 0, 1 << 30};
    RunSpec trial = spec;
    trial.faults = {fault};
    if (predict(trial.cfg, trial.records, faulty(trial)).result != kResultPass) continue;
    TestCube cube = fault_cube(trial.part, fault, rng);
    if (cube.bits.empty()) continue;
    TopupSolution solution = solve_topup(trial.cfg, {cube}, rng(), 0);
    if (!solution.left_out.empty()) continue;
    apply_topup(trial.records[1], solution);
    place_tables(trial.records);
    good_signatures(trial.cfg, trial.records, trial.part);
    if (predict(trial.cfg, trial.records, faulty(trial)).result != kResultFail) continue;
    chosen = trial;
    found = true;
    std::printf("stuck-at-%d on chain %d flop %d, missed by the pseudo-random run\n",
                fault.kind == Fault::STUCK1, fault.chain, fault.flop);
  }
  Harness h(t.argc, t.argv, t.seed, found ? faulty(chosen) : faulty(spec));
  if (!found) {
    h.error("no fault found that only the top-up pattern detects");
    return h.errors();
  }
  print_topup(chosen);
  RunPrediction p = topup_run(h, chosen);
  expect_eq(h, "model result with the fault", p.result, kResultFail);
  expect_eq(h, "class of interval 1", class_code(p.class_lo, 1), kResultFail);

  // The same image on the fault-free partition passes
  RunSpec clean = chosen;
  clean.faults.clear();
  h.part = Partition(faulty(clean));
  p = topup_run(h, clean);
  expect_eq(h, "model result without the fault", p.result, kResultPass);
  return h.errors();
}

// A slow OTP makes deterministic slots wait, while overrides and a
// diagnostic re-run compete for the reads
int test_topup_otp_slow(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int patterns = 4, length = 16;
  RunSpec spec = basic_spec(length, 2, patterns, t.seed);
  spec.cfg.diag_en = true;
  make_records(spec, rng, true, 0);
  // Eight words, twice the stream buffer, so the buffer cannot hold the
  // whole stream before the interval starts
  auto cubes = add_topup(spec, 0, patterns, 8, 30, rng);
  for (auto& record : spec.records) record.overrides = random_override_table(6, spec.cfg.pattern_last, rng);
  good_diag_table(spec.cfg, spec.records, spec.part);
  place_tables(spec.records);
  good_signatures(spec.cfg, spec.records, spec.part);
  pick_failing_fault(spec, rng, 0, 0, patterns - 1, 1024);
  print_topup(spec);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  h.record_shift_windows = true;
  h.otp.period = 90;
  check_cubes(h, spec, 0, cubes);
  RunPrediction p = topup_run(h, spec);
  expect_eq(h, "class of interval 0", p.interval_class[0], kResultFail);
  expect_diag_log(h, p);
  const int waited = windows_with_waits(h);
  std::printf("%d of %zu windows waited inside, first to last shift %llu cycles\n", waited, h.shift_windows.size(),
              (unsigned long long)(h.last_shift_cycle - h.first_shift_cycle));
  if (waited == 0) h.error("no deterministic slot waited with the slow OTP");
  return h.errors();
}

// Intermittent fault in the first attempt of a top-up interval
int test_topup_retry_intermittent(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int patterns = 3;
  RunSpec spec = basic_spec(14, 3, patterns, t.seed);
  spec.cfg.retry_limit = 1;
  make_records(spec, rng, true, 0);
  auto cubes = add_topup(spec, 1, 2, 0, 24, rng);
  pick_intermittent_fault(spec, rng, 1, patterns, 2 * patterns - 1);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  check_cubes(h, spec, 1, cubes);
  RunPrediction p = topup_run(h, spec);
  expect_eq(h, "model result", p.result, kResultIntermittent);
  if (h.otp.reads_of[spec.records[1].stream_addr] < 2) h.error("the retry did not read the stream again");
  return h.errors();
}

// A retry of a pseudo-random interval just before a top-up one
int test_topup_retry_before(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int patterns = 3;
  RunSpec spec = basic_spec(14, 3, patterns, t.seed);
  spec.cfg.retry_limit = 2;
  make_records(spec, rng, true, 0);
  auto cubes = add_topup(spec, 1, 3, 0, 24, rng);
  pick_intermittent_fault(spec, rng, 0, 0, patterns - 1);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  check_cubes(h, spec, 1, cubes);
  RunPrediction p = topup_run(h, spec);
  expect_eq(h, "model result", p.result, kResultIntermittent);
  expect_eq(h, "class of interval 0", p.interval_class[0], kResultIntermittent);
  return h.errors();
}

// Diagnostic re-run of a failing top-up interval whose successor's stream
// has already been read into the buffer
int test_topup_rerun_prefetched(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int patterns = 3, length = 14;
  RunSpec spec = basic_spec(length, 3, patterns, t.seed);
  spec.cfg.diag_en = true;
  make_records(spec, rng, true, 0);
  auto cubes1 = add_topup(spec, 1, 2, 1, 16, rng);
  auto cubes2 = add_topup(spec, 2, 2, 2, 16, rng);
  pick_failing_fault(spec, rng, 1, patterns, 2 * patterns - 1, 64);
  good_diag_table(spec.cfg, spec.records, spec.part);
  place_tables(spec.records);
  good_signatures(spec.cfg, spec.records, spec.part);
  print_topup(spec);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  check_cubes(h, spec, 1, cubes1);
  check_cubes(h, spec, 2, cubes2);
  RunPrediction p = topup_run(h, spec);
  expect_eq(h, "class of interval 1", p.interval_class[1], kResultFail);
  expect_eq(h, "re-runs", p.diag_rerun_windows.size(), 1);
  expect_diag_log(h, p);
  if (h.otp.reads_of[spec.records[2].stream_addr] < 2)
    h.error("the stream of interval 2 was not read again after the re-run");
  return h.errors();
}

enum class StreamStop { ABORT, DROOP, RST_N };

// Abort, droop pause or rst_n in the middle of a stream, then a fresh run
int run_stream_stop(const TestContext& t, StreamStop stop) {
  std::mt19937_64 rng(t.seed);
  const int patterns = 4, length = 16;
  RunSpec spec = basic_spec(length, 2, patterns, t.seed);
  make_records(spec, rng, true, 0);
  auto cubes = add_topup(spec, 0, patterns, 1, 20, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  check_cubes(h, spec, 0, cubes);
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  h.capture_patterns = p.capture_patterns;
  begin(h, spec);
  if (!h.wait_for([&] { return h.shifts_this_run == uint64_t(length + length / 2); }, 20000, "mid-stream shift"))
    return h.errors();
  uint32_t during = h.read(kRegStreamStatus);
  std::printf("STREAM_STATUS in window 1: 0x%08x\n", during);
  expect_eq(h, "STREAM_STATUS.INTERVAL in window 1", (during >> 16) & 0xF, 0);
  switch (stop) {
    case StreamStop::ABORT:
      abort_run(h);
      expect_stopped_run(h, StopExpect{kResultAborted, kCauseAbort});
      if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
      break;
    case StreamStop::DROOP: {
      const uint64_t shifts = h.shifts_this_run;
      h.droop_warn = true;
      h.ticks(60);
      h.droop_warn = false;
      if (h.shifts_this_run > shifts + 3) h.error("shifting did not pause on the droop warning");
      h.wait_run_end(200000);
      h.ticks(16);
      expect_prediction(h, read_log(h), p);
      expect_idle_outputs(h);
      expect_topup_end(h, spec, p);
      return h.errors();
    }
    case StreamStop::RST_N:
      h.set_rst_n(false);
      h.ticks(3);
      h.resetctl = ResetControllerModel{};
      h.set_rst_n(true);
      h.ticks(4);
      expect_eq(h, "STREAM_STATUS after rst_n", h.read(kRegStreamStatus), 0);
      break;
  }
  h.cubes.clear();
  check_cubes(h, spec, 0, cubes);
  p = topup_run(h, spec, false);
  expect_eq(h, "model result of the run after the stop", p.result, kResultPass);
  return h.errors();
}

int test_topup_abort_stream(const TestContext& t) { return run_stream_stop(t, StreamStop::ABORT); }
int test_topup_droop_stream(const TestContext& t) { return run_stream_stop(t, StreamStop::DROOP); }
int test_topup_rst_n_stream(const TestContext& t) { return run_stream_stop(t, StreamStop::RST_N); }

// Droop pause over the reseed of a top-up interval
int test_topup_droop_reseed(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int patterns = 3, length = 16;
  RunSpec spec = basic_spec(length, 2, patterns, t.seed);
  make_records(spec, rng, true, 0);
  auto cubes = add_topup(spec, 1, 2, 2, 20, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  check_cubes(h, spec, 1, cubes);
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  h.capture_patterns = p.capture_patterns;
  begin(h, spec);
  // At the last shift of interval 0, so that the pause holds the slot
  // boundary that reseeds interval 1
  if (!h.wait_for([&] { return h.shifts_this_run == uint64_t(patterns * length); }, 20000,
                  "last shift of interval 0"))
    return h.errors();
  h.droop_warn = true;
  h.ticks(40);
  h.droop_warn = false;
  h.wait_run_end(200000);
  h.ticks(16);
  expect_prediction(h, read_log(h), p);
  expect_idle_outputs(h);
  expect_topup_end(h, spec, p);
  if (h.droop_cycles == 0) h.error("no droop warning was driven");
  return h.errors();
}

// A slow but legal OTP and DROOP.LIMIT of 1: waits never count as droop
int test_topup_slow_droop_limit(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int patterns = 3, length = 16;
  RunSpec spec = basic_spec(length, 2, patterns, t.seed);
  spec.droop = (1u << 16) | 64;
  make_records(spec, rng, true, 0);
  auto cubes = add_topup(spec, 0, patterns, 4, 30, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  h.record_shift_windows = true;
  h.otp.period = 120;
  check_cubes(h, spec, 0, cubes);
  RunPrediction p = topup_run(h, spec);
  expect_eq(h, "model result", p.result, kResultPass);
  std::printf("%d windows waited inside\n", windows_with_waits(h));
  return h.errors();
}

// STOP_ON_FAIL after a failing interval whose successor's stream was
// prefetched, then a passing run after LOG_CLEAR
int test_topup_stop_prefetched(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int patterns = 3, length = 14;
  RunSpec spec = basic_spec(length, 3, patterns, t.seed);
  spec.cfg.stop_on_fail = true;
  make_records(spec, rng, true, 0);
  auto cubes = add_topup(spec, 1, 2, 1, 16, rng);
  pick_failing_fault(spec, rng, 0, 0, patterns - 1, 64);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  h.capture_patterns = p.capture_patterns;
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  h.wait_run_end(200000);
  h.ticks(16);
  expect_prediction(h, read_log(h), p);
  expect_eq(h, "model result", p.result, kResultFail);
  std::printf("STREAM_STATUS after the stop: 0x%08x, stream of interval 1 read %d times\n",
              h.read(kRegStreamStatus), h.otp.reads_of[spec.records[1].stream_addr]);

  if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
  RunSpec clean = spec;
  clean.faults.clear();
  h.part = Partition(faulty(clean));
  check_cubes(h, clean, 1, cubes);
  p = topup_run(h, clean, false);
  expect_eq(h, "model result of the second run", p.result, kResultPass);
  return h.errors();
}

// OTP at exactly the stated rate for C, with 16 override words per pattern
// and a diagnostic re-run. Only the first windows of the interval and the
// re-run's windows may wait.
int run_topup_rate(const TestContext& t, int channels) {
  std::mt19937_64 rng(t.seed);
  const int patterns = 6, length = 200;
  RunSpec spec = basic_spec(length, 1, patterns, t.seed);
  spec.cfg.diag_en = true;
  make_records(spec, rng, true, 0);
  spec.records[0].cap = CaptureCfg{};
  auto cubes = add_topup(spec, 0, patterns, channels, 40, rng);
  spec.records[0].overrides = random_override_table(8 * patterns, spec.cfg.pattern_last, rng);
  good_diag_table(spec.cfg, spec.records, spec.part);
  place_tables(spec.records);
  good_signatures(spec.cfg, spec.records, spec.part);
  pick_failing_fault(spec, rng, 0, 0, patterns - 1, 1024);
  print_topup(spec);
  const int rate = topup_rate_cycles(channels, true);
  std::printf("C %d: a word every %d cycles\n", channels, rate);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  h.record_shift_windows = true;
  h.otp.latency = rate - 1;
  h.otp.period = rate;
  check_cubes(h, spec, 0, cubes);
  RunPrediction p = topup_run(h, spec, true, 400000);
  expect_eq(h, "class of interval 0", p.interval_class[0], kResultFail);
  expect_diag_log(h, p);

  // Windows 2 to P-1 of the first attempt run in steady state
  const int capture_distance_min = capture_distance(CaptureCfg{}, 0, kScanEnK);
  for (int w = 2; w < patterns && size_t(w) < h.shift_windows.size(); ++w) {
    const ShiftWindow& window = h.shift_windows[size_t(w)];
    const uint64_t span = window.last_shift_cycle - window.first_shift_cycle;
    if (span != uint64_t(4 * (length - 1)))
      h.error("window " + std::to_string(w) + " waited inside for " + std::to_string(span - 4 * (length - 1)) +
              " cycles at the stated rate");
    const ShiftWindow& before = h.shift_windows[size_t(w - 1)];
    const uint64_t gap = window.first_shift_cycle - before.last_shift_cycle;
    if (gap != uint64_t(capture_distance_min))
      h.error("window " + std::to_string(w) + " started " + std::to_string(gap) + " cycles after the last shift, not " +
              std::to_string(capture_distance_min));
  }
  std::printf("%d of %zu windows waited inside\n", windows_with_waits(h), h.shift_windows.size());
  return h.errors();
}

int test_topup_rate_c1(const TestContext& t) { return run_topup_rate(t, 1); }
int test_topup_rate_c2(const TestContext& t) { return run_topup_rate(t, 2); }
int test_topup_rate_c4(const TestContext& t) { return run_topup_rate(t, 4); }
int test_topup_rate_c8(const TestContext& t) { return run_topup_rate(t, 8); }

// STREAM_STATUS while the stream is taken and after the run
int test_topup_stream_status(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int patterns = 4, length = 16;
  RunSpec spec = basic_spec(length, 2, patterns, t.seed);
  make_records(spec, rng, true, 0);
  auto cubes = add_topup(spec, 1, patterns, 8, 30, rng);
  print_topup(spec);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  check_cubes(h, spec, 1, cubes);
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  h.capture_patterns = p.capture_patterns;
  load_image(h, spec);
  h.power_on_reset();
  expect_eq(h, "STREAM_STATUS after rst_n", h.read(kRegStreamStatus), 0);
  configure(h, spec);
  start(h);
  const uint32_t length_words = uint32_t(stream_length(spec.records[1]));
  uint32_t previous_words = 0;
  int samples = 0;
  // Sample once per window over interval 1's deterministic windows
  for (int w = patterns; w < 2 * patterns; ++w) {
    if (!h.wait_for([&] { return h.shifts_this_run == uint64_t(w * length + length / 2); }, 20000, "window middle"))
      return h.errors();
    uint32_t status = h.read(kRegStreamStatus);
    std::printf("window %d: STREAM_STATUS 0x%08x\n", w, status);
    expect_eq(h, "STREAM_STATUS.INTERVAL", (status >> 16) & 0xF, 1);
    const uint32_t words = status & 0xFFFF;
    if (words < previous_words) h.error("STREAM_STATUS.WORDS went down within the stream");
    if (words > length_words) h.error("STREAM_STATUS.WORDS beyond STREAM_LEN");
    const bool left = w < 2 * patterns - 1;  // words still to leave the buffer
    if (left) expect_eq(h, "STREAM_STATUS.ACTIVE", (status >> 24) & 1, 1);
    // Shift L/2 - 1 of window w has injected from the word that holds bit
    // ((w - P) * L + L/2 - 1) * C, so that word has left the buffer
    const uint32_t needed = uint32_t(((w - patterns) * length + length / 2 - 1) * 8 / 64) + 1;
    if (words < needed) h.error("STREAM_STATUS.WORDS below the words already injected");
    previous_words = words;
    ++samples;
  }
  h.wait_run_end(200000);
  h.ticks(16);
  expect_prediction(h, read_log(h), p);
  expect_topup_end(h, spec, p);
  expect_eq(h, "STREAM_STATUS after the run", h.read(kRegStreamStatus),
            stream_status_register(int(length_words), 1, false));
  // START clears it
  if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
  h.begin_run();
  if (!h.write(kRegCtrl, kCtrlStart)) h.error("START refused");
  h.tick();
  expect_eq(h, "STREAM_STATUS right after START", h.read(kRegStreamStatus), 0);
  h.wait_run_end(200000);
  return h.errors();
}

// A version 0x01 image: word 12 never read, every interval pseudo-random
int test_topup_version1(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(16, 2, 3, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  RunPrediction p = topup_run(h, spec);
  expect_eq(h, "image version", (h.otp.image.word(0) >> 24) & 0xFF, kHeaderVersion);
  expect_eq(h, "model result", p.result, kResultPass);
  for (int i = 0; i < 2; ++i)
    expect_eq(h, "reads of word 12", h.otp.reads_of[kRecordBase + kRecordStride * uint32_t(i) + kRecordWordTopup], 0);
  expect_eq(h, "STREAM_STATUS", h.read(kRegStreamStatus), 0);
  expect_shift_span(h, spec);
  return h.errors();
}

// Manufacturing mode with a top-up image in the OTP: nothing is read and
// the tester sees exactly the model's outputs
int test_topup_mfg_unchanged(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec image = basic_spec(12, 1, 3, t.seed);
  make_records(image, rng, true, 0);
  add_topup(image, 0, 2, 0, 12, rng);

  RunConfig cfg;
  cfg.mode = 1;
  cfg.shift_len = 12;
  cfg.pattern_last = 3;
  cfg.x_seed = t.seed;
  PartitionConfig part;
  part.length = 12;
  part.logic_seed = t.seed * 613 + 11;
  std::vector<TestCube> cubes;
  for (int p = 0; p < 4; ++p) cubes.push_back(random_cube(12, 10, rng));
  MfgSolution solution = solve_compressed(cfg, cubes, rng());
  ManufacturingPrediction prediction = predict_manufacturing(cfg, MfgConfig{}, part, solution.tester_si);
  Tester tester(prediction, solution.tester_si);

  Harness h(t.argc, t.argv, t.seed, part);
  load_image(h, image);
  h.allowed_captures.clear();
  h.tester = [&tester](uint64_t cycle, uint8_t so) { return tester.edge(cycle, so); };
  h.power_on_reset();
  if (!h.write(kRegMode, 1)) h.error("MODE write refused");
  if (!h.write(kRegRun, run_register(cfg))) h.error("RUN write refused");
  start(h);
  const uint64_t deadline = h.cycle() + 4 * prediction.tester_so.size() + 20000;
  while (h.cycle() < deadline && !(h.handoff_done && tester.finished())) h.tick();
  h.wait_run_end(100000);
  h.ticks(16);
  h.tester = nullptr;
  std::printf("%s\n", tester.report().c_str());
  if (!tester.aligned()) h.error("tester never saw the sync word");
  if (!tester.mismatches().empty()) h.error("tester_so mismatches, see the tester report");
  expect_eq(h, "RESULT", result_code(h.read(kRegResult)), kResultComplete);
  expect_eq(h, "CAUSE", h.read(kRegCause), 0);
  expect_eq(h, "OTP reads in manufacturing mode", uint64_t(h.otp.reads), 0);
  expect_eq(h, "STREAM_STATUS", h.read(kRegStreamStatus), 0);
  expect_error_pair(h, false);
  return h.errors();
}

const bool registered = register_tests({
    {"topup_mixed", test_topup_mixed},
    {"topup_c1", test_topup_c1},
    {"topup_c2", test_topup_c2},
    {"topup_c4", test_topup_c4},
    {"topup_c8", test_topup_c8},
    {"topup_d1", test_topup_d1},
    {"topup_dp", test_topup_dp},
    {"topup_short_shift", test_topup_short_shift},
    {"topup_c1_partial", test_topup_c1_partial},
    {"topup_partition_fault", test_topup_partition_fault},
    {"topup_otp_slow", test_topup_otp_slow},
    {"topup_retry_intermittent", test_topup_retry_intermittent},
    {"topup_retry_before", test_topup_retry_before},
    {"topup_rerun_prefetched", test_topup_rerun_prefetched},
    {"topup_abort_stream", test_topup_abort_stream},
    {"topup_droop_stream", test_topup_droop_stream},
    {"topup_rst_n_stream", test_topup_rst_n_stream},
    {"topup_droop_reseed", test_topup_droop_reseed},
    {"topup_slow_droop_limit", test_topup_slow_droop_limit},
    {"topup_stop_prefetched", test_topup_stop_prefetched},
    {"topup_rate_c1", test_topup_rate_c1},
    {"topup_rate_c2", test_topup_rate_c2},
    {"topup_rate_c4", test_topup_rate_c4},
    {"topup_rate_c8", test_topup_rate_c8},
    {"topup_stream_status", test_topup_stream_status},
    {"topup_version1", test_topup_version1},
    {"topup_mfg_unchanged", test_topup_mfg_unchanged},
});

}  // namespace

}  // namespace uvl
