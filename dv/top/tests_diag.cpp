// Diagnostic re-runs and the fail FIFO at the top level
#include <algorithm>
#include <cstdio>

#include "tests.h"

namespace uvl {

namespace {

// Both domains pulse once on the same edge, so a stuck flop's error stays in
// its own chain and its 16-chain group
const CaptureCfg kSingleEdge{1, 1, true, 0};

RunSpec diag_spec(int length, int intervals, int patterns, uint64_t seed, std::mt19937_64& rng,
                  const CaptureCfg& cap = kSingleEdge) {
  RunSpec spec = basic_spec(length, intervals, patterns, seed);
  spec.cfg.diag_en = true;
  spec.records.resize(size_t(intervals));
  for (int i = 0; i < intervals; ++i) {
    spec.records[size_t(i)].index = i;
    spec.records[size_t(i)].seed = rng() | 1;
    spec.records[size_t(i)].cap = cap;
  }
  return spec;
}

// Signatures and diagnostic tables of the fault-free partition
void finish_records(RunSpec& spec, std::mt19937_64& rng) {
  make_records(spec, rng, false);
  good_diag_table(spec.cfg, spec.records, spec.part);
  place_tables(spec.records);
}

// A fault of the given kinds, on an unmasked chain, for which the model
// predicts a fail with at least min_pushes FIFO pushes
bool pick_fault(RunSpec& spec, std::mt19937_64& rng, const std::vector<Fault::Kind>& kinds,
                int chain_count, size_t min_pushes, size_t max_pushes = 1000,
                int first_capture = 0, int last_capture = 1 << 30) {
  std::vector<Fault> others = spec.faults;
  for (int attempt = 0; attempt < 400; ++attempt) {
    Fault fault{kinds[rng() % kinds.size()], int(rng() % uint64_t(chain_count)),
                int(rng() % uint64_t(spec.cfg.shift_len)), first_capture, last_capture};
    bool masked = false;
    for (auto& record : spec.records) masked = masked || bit_of(record.mask, fault.chain);
    if (masked) continue;
    spec.faults = others;
    spec.faults.push_back(fault);
    RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
    if (p.result == kResultFail && p.diag_pushes.size() >= min_pushes &&
        p.diag_pushes.size() <= max_pushes)
      return true;
  }
  spec.faults = others;
  return false;
}

// Setup problems are reported before any harness exists, so that only one
// model is alive at a time
int setup_error(const char* what) {
  std::printf("ERROR test setup: %s\n", what);
  return 1;
}

void check_eq(int& errors, const char* what, uint64_t seen, uint64_t expected) {
  if (seen == expected) return;
  std::printf("ERROR %s: expected 0x%llx, seen 0x%llx\n", what, (unsigned long long)expected,
              (unsigned long long)seen);
  ++errors;
}

void print_faults(const RunSpec& spec) {
  for (const Fault& fault : spec.faults)
    std::printf("fault kind %d chain %d (group %d) flop %d captures %d to %d\n", int(fault.kind),
                fault.chain, fault.chain / 16, fault.flop, fault.first_capture, fault.last_capture);
}

RunPrediction run_diag(Harness& h, RunSpec& spec) {
  h.strict_timing = false;
  RunPrediction p = run_and_check(h, spec);
  expect_diag_log(h, p);
  return p;
}

int test_diag_stuck(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = diag_spec(12, 2, 6, t.seed, rng);
  finish_records(spec, rng);
  if (!pick_fault(spec, rng, {Fault::STUCK0, Fault::STUCK1}, kNumChains, 2, 16))
    return setup_error("no stuck-at fault found that fails");
  print_faults(spec);
  Harness run(t.argc, t.argv, t.seed, faulty(spec));
  RunPrediction p = run_diag(run, spec);
  expect_eq(run, "model result", p.result, kResultFail);

  // Every entry names the faulty chain's group and nothing else
  uint32_t group = 1u << (spec.faults[0].chain / 16);
  for (const DiagEntry& entry : p.fifo)
    if (entry.groups != group) run.error("model entry " + entry_text(entry) + " names other groups");
  if (!p.fifo.empty())
    std::printf("first failing pattern %d of interval %d\n", p.fifo[0].pattern, p.fifo[0].interval);
  return run.errors();
}

// Two stuck-at faults in different groups, with low-toggle shift and
// overrides that the re-run must repeat
int test_diag_two_faults(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = diag_spec(10, 1, 10, t.seed, rng);
  spec.records[0].low_toggle = 2;
  for (int pattern = 1; pattern < 10; pattern += 3) {
    OverrideEntry entry;
    entry.pattern = pattern;
    entry.group = int(rng() % kChainGroups);
    entry.mask = uint64_t(1) << (rng() % 64);
    spec.records[0].overrides.push_back(entry);
  }
  finish_records(spec, rng);
  bool found = pick_fault(spec, rng, {Fault::STUCK0, Fault::STUCK1}, kNumChains, 1, 16);
  for (int attempt = 0; found && attempt < 50; ++attempt) {
    std::vector<Fault> first = {spec.faults[0]};
    spec.faults = first;
    found = pick_fault(spec, rng, {Fault::STUCK0, Fault::STUCK1}, kNumChains, 2, 16);
    if (found && spec.faults[1].chain / 16 != spec.faults[0].chain / 16) break;
  }
  if (!found || spec.faults.size() != 2 || spec.faults[1].chain / 16 == spec.faults[0].chain / 16)
    return setup_error("no pair of faults in different groups");
  print_faults(spec);
  Harness run(t.argc, t.argv, t.seed, faulty(spec));
  run.record_shift_windows = true;
  RunPrediction p = run_diag(run, spec);

  // The re-run holds the same groups as the first attempt, pattern by pattern
  const int patterns = spec.cfg.pattern_last + 1;
  int rerun = p.diag_rerun_windows.empty() ? -1 : p.diag_rerun_windows[0];
  for (size_t w = 0; w < run.shift_windows.size(); ++w) {
    int pattern = int(w) < patterns ? int(w) : int(w) - rerun;
    if (rerun < 0 || pattern < 0 || pattern >= patterns) continue;
    uint8_t held = held_groups(0, pattern, spec.records[0].low_toggle);
    if (run.shift_windows[w].constant_groups() != held)
      run.error("window " + std::to_string(w) + ": constant group mask " +
                std::to_string(run.shift_windows[w].constant_groups()) + ", expected " +
                std::to_string(held));
  }
  if (rerun < 0) run.error("the model runs no re-run");
  uint32_t groups = 0, allowed = 0;
  for (const Fault& fault : spec.faults) allowed |= 1u << (fault.chain / 16);
  for (const DiagEntry& entry : p.fifo) groups |= entry.groups;
  expect_eq(run, "groups named by the model's entries", groups, allowed);
  return run.errors();
}

// A slow-to-rise or slow-to-fall flop, caught by launch-on-capture pulses
int test_diag_transition(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = diag_spec(16, 1, 12, t.seed, rng, CaptureCfg{3, 2, false, 1});
  finish_records(spec, rng);
  if (!pick_fault(spec, rng, {Fault::SLOW_RISE, Fault::SLOW_FALL}, 256, 1, 16))
    return setup_error("no transition fault found that fails");
  print_faults(spec);
  Harness run(t.argc, t.argv, t.seed, faulty(spec));
  run_diag(run, spec);
  return run.errors();
}

// More failing patterns than the FIFO holds
int test_diag_overflow(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = diag_spec(8, 1, 40, t.seed, rng);
  finish_records(spec, rng);
  if (!pick_fault(spec, rng, {Fault::STUCK0, Fault::STUCK1}, kNumChains, 20))
    return setup_error("no fault with more than 20 failing patterns");
  print_faults(spec);
  Harness run(t.argc, t.argv, t.seed, faulty(spec));
  RunPrediction p = run_diag(run, spec);
  std::printf("pushes %zu, dropped %u\n", p.diag_pushes.size(), p.fifo_dropped);
  expect_eq(run, "model FIFO entries", p.fifo.size(), kFailFifoDepth);
  expect_eq(run, "model drop count", p.fifo_dropped, p.diag_pushes.size() - kFailFifoDepth);
  return run.errors();
}

// FIFO read through FIFO_HEAD and FIFO_POP while the run goes on, so that
// nothing is dropped although the run pushes more than 16 entries
int test_diag_fifo_live(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = diag_spec(10, 3, 8, t.seed, rng);
  finish_records(spec, rng);
  if (!pick_fault(spec, rng, {Fault::STUCK0, Fault::STUCK1}, kNumChains, 17))
    return setup_error("no fault with more than 16 failing patterns");
  print_faults(spec);
  Harness run(t.argc, t.argv, t.seed, faulty(spec));
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  run.strict_timing = false;
  load_image(run, spec);
  run.power_on_reset();
  configure(run, spec);
  start(run);
  std::vector<DiagEntry> seen;
  int popped_while_running = 0;
  for (uint64_t limit = run.cycle() + 400000; run.cycle() < limit;) {
    run.ticks(20);
    uint32_t status = run.read(kRegStatus);
    uint32_t result = result_code(run.read(kRegResult));
    if (!(status & 4) && result != kResultRunning) break;
    std::vector<DiagEntry> entries = drain_fifo(run, 4);
    if (status & 4) popped_while_running += int(entries.size());
    seen.insert(seen.end(), entries.begin(), entries.end());
  }
  run.ticks(16);
  Log log = read_log(run);
  expect_prediction(run, log, p);
  std::vector<DiagEntry> rest = drain_fifo(run);
  seen.insert(seen.end(), rest.begin(), rest.end());
  std::printf("%d entries popped during the run, %zu after\n", popped_while_running, rest.size());
  if (!popped_while_running) run.error("no entry was popped while the run was active");
  expect_eq(run, "FIFO_STATUS.DROPPED", run.read(kRegFifoStatus) >> 16, 0);
  size_t count = std::max(seen.size(), p.diag_pushes.size());
  for (size_t n = 0; n < count; ++n) {
    std::string expected = n < p.diag_pushes.size() ? entry_text(p.diag_pushes[n]) : "none";
    std::string got = n < seen.size() ? entry_text(seen[n]) : "none";
    if (expected != got)
      run.error("entry " + std::to_string(n) + ": expected " + expected + ", seen " + got);
  }
  expect_eq(run, "DIAG_RUN", run.read(kRegDiagRun), p.diag_run);
  return run.errors();
}

// Interval 0 has no diagnostic table, interval 1 has one
int test_diag_no_table(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int length = 10, patterns = 4;
  RunSpec spec = diag_spec(length, 2, patterns, t.seed, rng);
  make_records(spec, rng, false);
  good_diag_table(spec.cfg, spec.records, spec.part);
  spec.records[0].diag_table.clear();
  place_tables(spec.records);
  if (!pick_fault(spec, rng, {Fault::STUCK0, Fault::STUCK1}, kNumChains, 1))
    return setup_error("no stuck-at fault found that fails");
  print_faults(spec);
  Harness run(t.argc, t.argv, t.seed, faulty(spec));
  expect_eq(run, "record 0 table address", spec.records[0].diag_addr, 0);
  RunPrediction p = run_diag(run, spec);
  expect_eq(run, "model DIAG_RUN.NO_TABLE", p.diag_run >> 16, 1);
  int reruns = __builtin_popcount(p.diag_run & 0xFFFF);
  expect_eq(run, "shift pulses", run.shifts_this_run,
            uint64_t((2 * patterns + 1 + reruns * (patterns + 1)) * length));
  return run.errors();
}

// Failing run shared by the abort, droop and table-error cases: a fault in
// every pattern, so that interval 0 fails and is re-run
struct RerunSetup {
  RunSpec spec;
  RunPrediction p;
  uint64_t rerun_shift = 0;  // shifts of the run before the re-run's first shift
};

bool rerun_setup(const TestContext& t, std::mt19937_64& rng, RerunSetup& s) {
  s.spec = diag_spec(12, 2, 5, t.seed, rng);
  finish_records(s.spec, rng);
  if (!pick_fault(s.spec, rng, {Fault::STUCK0, Fault::STUCK1}, kNumChains, 2, 16)) return false;
  print_faults(s.spec);
  s.p = predict(s.spec.cfg, s.spec.records, faulty(s.spec));
  if (s.p.diag_rerun_windows.empty()) return false;
  s.rerun_shift = uint64_t(s.p.diag_rerun_windows[0]) * uint64_t(s.spec.cfg.shift_len);
  return true;
}

int test_diag_abort_rerun(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RerunSetup s;
  if (!rerun_setup(t, rng, s)) return setup_error("no failing run with a re-run");
  Harness h(t.argc, t.argv, t.seed, faulty(s.spec));
  h.strict_timing = false;
  load_image(h, s.spec);
  h.power_on_reset();
  configure(h, s.spec);
  start(h);
  // The re-run has started once its first table word was read
  uint32_t table = s.spec.records[0].diag_addr;
  uint64_t target = s.rerun_shift + uint64_t(2 * s.spec.cfg.shift_len) + 3;
  if (!h.wait_for([&] { return h.otp.reads_of[table] > 0 && h.shifts_this_run >= target; },
                  200000, "shifts of the re-run"))
    return h.errors();
  ApbResult abort = h.apb(true, kRegCtrl, kCtrlAbort);
  uint64_t abort_cycle = h.cycle();
  if (abort.slverr) h.error("ABORT refused");
  if (!h.wait_for([&] { return h.rh_req(); }, 2000, "rh_req after the abort"))
    return h.errors();
  long long cycles = (long long)(h.rh_req_rise_cycle - abort_cycle);
  metric("abort_to_rh_req_cycles", cycles);
  if (cycles > 256) h.error("abort to rh_req over 256 cycles");
  expect_stopped_run(h, StopExpect{kResultAborted, kCauseMismatch | kCauseAbort});
  return h.errors();
}

// Window whose first shift loads pattern 0 of the interval for the second
// time, which is the re-run's unload-invalid window, or -1
int rerun_first_window(const Harness& h, const RunSpec& spec, int interval) {
  Bits512 first_load = phase_shift(spec.records[size_t(interval)].seed);
  int seen = 0;
  for (size_t w = 0; w < h.shift_windows.size(); ++w)
    if (h.shift_windows[w].first == first_load && ++seen == 2) return int(w);
  return -1;
}

// With L = 1 a window is one shift and one capture pulse, so an ABORT swept
// cycle by cycle over the end of a re-run lands before, inside and after the
// window that unloads the re-run's last pattern. DIAG_RUN and DIAG_CLEAN stay
// clear for an ABORT taken at or before that unload's shift edge, although
// the slot under way still completes the shift, and show the model's values
// once the next window has shifted or the exit has begun. In between they
// switch once, from clear to the model's values. The sweeps re-run
// interval 0 finding every pattern matching, interval 0 finding failing
// patterns, the last interval, whose re-run ends with the flush window, and
// intervals of two and of one pattern.
//
// Where the re-run starts is found from the chain inputs of a run without an
// ABORT, because at L = 1 the compare may come after the next window has
// begun, and that window then runs before the re-run.
int test_diag_abort_rerun_l1(const TestContext& t) {
  const int intervals = 3;
  struct Sweep {
    int interval;
    bool rerun_fails;
    int patterns;
    CaptureCfg cap;
    int otp_latency;
  };
  // The longest capture train and a slow OTP, which makes windows wait for
  // their records and table words, change where a window can be cut
  const CaptureCfg longest{4, 4, true, 6};
  const Sweep sweeps[] = {{0, false, 4, kSingleEdge, 2},  {0, true, 4, kSingleEdge, 2},
                          {intervals - 1, false, 4, kSingleEdge, 2}, {1, false, 2, kSingleEdge, 2},
                          {0, true, 4, longest, 2},  {0, false, 4, kSingleEdge, 9},
                          {1, false, 1, kSingleEdge, 2}};
  int errors = 0;
  // ABORTs taken before the window ahead of the last one shifted, after it,
  // after the last window's shift, and after the next window's shift
  int landed[4] = {0, 0, 0, 0};
  for (const Sweep& sweep : sweeps) {
    const int interval = sweep.interval, patterns = sweep.patterns;
    const uint32_t bit = 1u << interval;
    std::mt19937_64 rng(t.seed + uint64_t(interval) + uint64_t(sweep.rerun_fails));
    RunSpec spec = diag_spec(1, intervals, patterns, t.seed, rng, sweep.cap);
    finish_records(spec, rng);
    int first_capture = interval * patterns;
    int last_capture = sweep.rerun_fails ? 1 << 30 : first_capture + patterns - 1;
    size_t min_pushes = sweep.rerun_fails ? 2 : 0;
    if (!pick_fault(spec, rng, {Fault::STUCK0, Fault::STUCK1}, kNumChains, min_pushes, 1000,
                    first_capture, last_capture))
      return setup_error("no stuck-at fault that fails the interval");
    print_faults(spec);
    RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
    if (!(p.diag_run & bit) || (p.diag_run & (bit - 1)))
      return setup_error("the model does not re-run the interval first");
    if (bool(p.diag_clean & bit) == sweep.rerun_fails)
      return setup_error("the re-run does not find what the sweep needs");
    std::printf("interval %d, capture %d A %d B, OTP latency %d: model RESULT %d DIAG_RUN 0x%x "
                "DIAG_CLEAN 0x%x, %zu pushes\n",
                interval, sweep.cap.pulses_a, sweep.cap.pulses_b, sweep.otp_latency, p.result,
                p.diag_run, p.diag_clean, p.diag_pushes.size());

    int first_window = -1, last_window = -1;
    uint64_t run_shifts = 0;
    {
      Harness h(t.argc, t.argv, t.seed, faulty(spec));
      h.record_shift_windows = true;
      h.otp.latency = sweep.otp_latency;
      run_diag(h, spec);
      first_window = rerun_first_window(h, spec, interval);
      if (first_window < 0) h.error("no window loads the interval's first pattern a second time");
      last_window = first_window + patterns;
      run_shifts = h.shifts_this_run;
      std::printf("re-run windows %d to %d\n", first_window, last_window);
      errors += h.errors();
      if (first_window < 0) return errors;
    }

    bool switched = false;

    // From the re-run's first shift to two windows after the re-run
    const int window_cycles = capture_distance(sweep.cap, 0, kScanEnK) + 2 * sweep.otp_latency;
    const int offsets = window_cycles * (patterns + 3);
    // One harness serves the whole sweep, with a power-on reset before each
    // run, because every harness leaves its own coverage file. Each reset
    // starts on a multiple of 8 cycles, as in a new harness, so that clk_b
    // has the same phase in every run.
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    h.strict_timing = false;
    h.record_shift_windows = true;
    h.otp.latency = sweep.otp_latency;
    load_image(h, spec);
    for (int offset = 0; offset < offsets; ++offset) {
      const int errors_before = h.errors();
      h.ticks(int(8 - h.cycle() % 8) % 8);
      h.power_on_reset();
      configure(h, spec);
      start(h);

      // At L = 1 window w ends its shift with w + 1 shifts
      if (!h.wait_for([&] { return h.shifts_this_run > uint64_t(first_window); }, 200000,
                      "the re-run's first shift"))
        break;
      h.ticks(offset);
      bool exit_started = h.rh_req_rise_count > 0;

      // The write is taken at the edge that ends its access phase, so only
      // the shifts before that edge came ahead of the ABORT
      h.start_apb(true, kRegCtrl, kCtrlAbort);
      h.tick();
      int shifts_at_abort = int(h.shifts_this_run);
      h.wait_for([&] { return h.apb_done(); }, 20, "ABORT write");
      if (h.apb_last().slverr) h.error("ABORT refused");

      // The exit begins after the flush window's shift, and an ABORT in the
      // exit is ignored
      h.wait_run_end(50000);
      bool flush_done = uint64_t(shifts_at_abort) >= run_shifts;
      bool ignored = exit_started ||
                     (flush_done && result_code(h.read(kRegResult)) != kResultAborted);
      if (ignored) {
        h.ticks(16);
        expect_prediction(h, read_log(h), p);
        expect_idle_outputs(h);
      } else {
        expect_stopped_run(h, StopExpect{kResultAborted, kCauseMismatch | kCauseAbort});
      }
      if (int(h.shifts_this_run) > last_window &&
          rerun_first_window(h, spec, interval) != first_window)
        h.error("the re-run started in another window than without the ABORT");
      bool last_before = shifts_at_abort > last_window;
      bool moved_on = shifts_at_abort > last_window + 1 || ignored;
      ++landed[std::min(3, std::max(0, shifts_at_abort - last_window + 1))];
      uint32_t diag_run = h.read(kRegDiagRun), diag_clean = h.read(kRegDiagClean);
      bool shown = (diag_run & bit) || (diag_clean & bit);
      std::printf("offset %d: %d shifts at the ABORT, %llu at the end, ABORT ignored %d, DIAG_RUN "
                  "0x%x DIAG_CLEAN 0x%x\n",
                  offset, shifts_at_abort, (unsigned long long)h.shifts_this_run, int(ignored),
                  diag_run, diag_clean);
      if (!last_before && !ignored && shown)
        h.error("DIAG_RUN or DIAG_CLEAN shows a re-run whose last unload had not shifted when the "
                "ABORT was taken");
      if (switched && !shown) h.error("DIAG_RUN clear for a later ABORT than one that left it set");
      switched = switched || shown;
      if (moved_on || shown) {
        expect_eq(h, "DIAG_RUN.RERUN of the interval", diag_run & bit, p.diag_run & bit);
        expect_eq(h, "DIAG_CLEAN of the interval", diag_clean & bit, p.diag_clean & bit);
      }
      expect_eq(h, "DIAG_RUN of other intervals", diag_run & ~bit, 0);
      expect_eq(h, "DIAG_CLEAN of other intervals", diag_clean & ~bit, 0);

      // What was pushed before the ABORT stays, in the model's order
      expect_eq(h, "FIFO_STATUS.DROPPED", h.read(kRegFifoStatus) >> 16, 0);
      std::vector<DiagEntry> seen = drain_fifo(h);
      if (seen.size() > p.diag_pushes.size()) h.error("more FIFO entries than the model pushes");
      for (size_t n = 0; n < seen.size() && n < p.diag_pushes.size(); ++n)
        if (!(seen[n] == p.diag_pushes[n]))
          h.error("FIFO entry " + std::to_string(n) + ": expected " +
                  entry_text(p.diag_pushes[n]) + ", seen " + entry_text(seen[n]));
      if (h.errors() > errors_before)
        std::printf("failing case: interval %d, P %d, re-run fails %d, OTP latency %d, offset %d\n",
                    interval, patterns, int(sweep.rerun_fails), sweep.otp_latency, offset);
    }
    errors += h.errors();
  }
  std::printf("ABORTs before the shift ahead of the last re-run window %d, after it %d, after the "
              "last window's shift %d, after the next window's shift %d\n",
              landed[0], landed[1], landed[2], landed[3]);
  for (int place = 0; place < 4; ++place)
    check_eq(errors, "sweeps without an ABORT at one of the four places", landed[place] > 0, 1);
  return errors;
}

// Re-runs of one-pattern intervals, the shortest a re-run can be, over a
// few shift lengths
int test_diag_rerun_p1(const TestContext& t) {
  int errors = 0;
  for (int length : {1, 2, 4, 16}) {
    std::mt19937_64 rng(t.seed + uint64_t(length));
    RunSpec spec = diag_spec(length, 3, 1, t.seed, rng);
    finish_records(spec, rng);
    if (!pick_fault(spec, rng, {Fault::STUCK0, Fault::STUCK1}, kNumChains, 0, 1000, 1, 1))
      return setup_error("no stuck-at fault that fails interval 1");
    std::printf("--- L %d\n", length);
    print_faults(spec);
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    RunPrediction p = run_diag(h, spec);
    expect_eq(h, "model DIAG_RUN", p.diag_run, 2);
    if (h.errors()) std::printf("failing case: L %d\n", length);
    errors += h.errors();
  }
  return errors;
}

// An uncorrectable word in the diagnostic table is a BIST fault when read
int test_diag_table_uncorrectable(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RerunSetup s;
  if (!rerun_setup(t, rng, s)) return setup_error("no failing run with a re-run");
  Harness h(t.argc, t.argv, t.seed, faulty(s.spec));
  h.strict_timing = false;
  load_image(h, s.spec);
  uint32_t bad_word = s.spec.records[0].diag_addr + 2;
  h.otp.data_flip[bad_word] = 0x0000100000000200ull;
  h.power_on_reset();
  configure(h, s.spec);
  start(h);
  if (!h.wait_for([&] { return h.rh_req(); }, 200000, "rh_req")) return h.errors();
  if (!h.otp.bad_response_cycle) {
    h.error("the bad table word was never read");
  } else {
    long long cycles = (long long)(h.rh_req_rise_cycle - h.otp.bad_response_cycle);
    std::printf("uncorrectable table word to rh_req %lld cycles\n", cycles);
    metric("bist_fault_to_rh_req_cycles", cycles);
    if (cycles > 256) h.error("BIST fault to rh_req over 256 cycles");
  }
  if (h.shifts_this_run <= s.rerun_shift) h.error("the run ended before the re-run");
  expect_stopped_run(h, StopExpect{kResultBistFault, kCauseMismatch | kCauseOtpUncorrectable});
  return h.errors();
}

// A droop pause inside the re-run changes timing only
int test_diag_droop(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RerunSetup s;
  if (!rerun_setup(t, rng, s)) return setup_error("no failing run with a re-run");
  Harness h(t.argc, t.argv, t.seed, faulty(s.spec));
  h.strict_timing = false;
  load_image(h, s.spec);
  h.power_on_reset();
  configure(h, s.spec);
  start(h);
  uint32_t table = s.spec.records[0].diag_addr;
  uint64_t target = s.rerun_shift + uint64_t(s.spec.cfg.shift_len) + 5;
  if (h.wait_for([&] { return h.otp.reads_of[table] > 0 && h.shifts_this_run >= target; },
                 200000, "shifts of the re-run")) {
    h.droop_warn = true;
    h.ticks(300);
    uint64_t shifts = h.shifts_this_run;
    h.ticks(20);
    expect_eq(h, "shifts during the droop pause", h.shifts_this_run, shifts);
    h.droop_warn = false;
  }
  h.wait_run_end(200000);
  h.ticks(16);
  Log log = read_log(h);
  expect_prediction(h, log, s.p);
  expect_diag_log(h, s.p);
  expect_idle_outputs(h);
  return h.errors();
}

// A fault only in the first attempt of interval 1: the re-run finds every
// pattern matching and the interval stays a fail
int test_diag_clean(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int patterns = 5;
  RunSpec spec = diag_spec(12, 3, patterns, t.seed, rng);
  finish_records(spec, rng);
  if (!pick_fault(spec, rng, {Fault::STUCK0, Fault::STUCK1}, kNumChains, 0, 1000, patterns,
                  2 * patterns - 1))
    return setup_error("no fault that fails interval 1");
  print_faults(spec);
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  RunConfig other = spec.cfg;
  other.retry_after_boundary_capture = !other.retry_after_boundary_capture;
  RunPrediction q = predict(other, spec.records, faulty(spec));
  Harness run(t.argc, t.argv, t.seed, faulty(spec));
  expect_eq(run, "model DIAG_CLEAN", p.diag_clean, 2);
  expect_eq(run, "model DIAG_CLEAN with the other retry timing", q.diag_clean, 2);
  expect_eq(run, "model class of interval 1", p.interval_class[1], kResultFail);
  run_diag(run, spec);
  return run.errors();
}

// STOP_ON_FAIL with DIAG_EN: the run stops after the re-run
int test_diag_stop_on_fail(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = diag_spec(10, 3, 4, t.seed, rng);
  spec.cfg.stop_on_fail = true;
  finish_records(spec, rng);
  if (!pick_fault(spec, rng, {Fault::STUCK0, Fault::STUCK1}, kNumChains, 1, 16))
    return setup_error("no stuck-at fault found that fails");
  print_faults(spec);
  Harness run(t.argc, t.argv, t.seed, faulty(spec));
  RunPrediction p = run_diag(run, spec);
  expect_eq(run, "model class of interval 2", p.interval_class[2], 0);
  return run.errors();
}

// Diagnostics change none of the run's result registers
int test_diag_result_same(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = diag_spec(10, 3, 4, t.seed, rng);
  spec.cfg.retry_limit = 1;
  finish_records(spec, rng);
  if (!pick_fault(spec, rng, {Fault::STUCK0, Fault::STUCK1}, kNumChains, 1, 16))
    return setup_error("no stuck-at fault found that fails");
  print_faults(spec);
  Log logs[2];
  int errors = 0;
  for (int diag = 0; diag < 2; ++diag) {
    RunSpec variant = spec;
    variant.cfg.diag_en = diag;
    Harness run(t.argc, t.argv, t.seed, faulty(variant));
    run.strict_timing = false;
    run_and_check(run, variant);
    logs[diag] = read_log(run);
    errors += run.errors();
  }
  check_eq(errors, "RESULT with and without diagnostics", logs[1].result, logs[0].result);
  check_eq(errors, "CAUSE with and without diagnostics", logs[1].cause, logs[0].cause);
  check_eq(errors, "CLASS_LO with and without diagnostics", logs[1].class_lo, logs[0].class_lo);
  check_eq(errors, "CLASS_HI with and without diagnostics", logs[1].class_hi, logs[0].class_hi);
  check_eq(errors, "RETRIES with and without diagnostics", logs[1].retries, logs[0].retries);
  check_eq(errors, "SIG_LO with and without diagnostics", logs[1].sig_lo, logs[0].sig_lo);
  check_eq(errors, "SIG_HI with and without diagnostics", logs[1].sig_hi, logs[0].sig_hi);
  return errors;
}

// Cost of one re-run at L = 200 and P = 16
int test_diag_cost(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int length = 200, patterns = 16;
  RunSpec spec = diag_spec(length, 1, patterns, t.seed, rng);
  finish_records(spec, rng);
  if (!pick_fault(spec, rng, {Fault::STUCK0, Fault::STUCK1}, kNumChains, 1, 16))
    return setup_error("no stuck-at fault found that fails");
  print_faults(spec);
  long long span[2] = {0, 0};
  uint64_t shifts[2] = {0, 0};
  int errors = 0;
  for (int diag = 0; diag < 2; ++diag) {
    RunSpec variant = spec;
    variant.cfg.diag_en = diag;
    Harness run(t.argc, t.argv, t.seed, faulty(variant));
    run.strict_timing = false;
    RunPrediction p = run_and_check(run, variant);
    if (diag) expect_diag_log(run, p);
    span[diag] = (long long)(run.rh_req_rise_cycle - run.start_cycle);
    shifts[diag] = run.shifts_this_run;
    errors += run.errors();
  }
  std::printf("start to rh_req %lld cycles without diagnostics, %lld with\n", span[0], span[1]);
  if (shifts[1] - shifts[0] != uint64_t((patterns + 1) * length))
    check_eq(errors, "extra shift pulses of the re-run", shifts[1] - shifts[0],
             uint64_t((patterns + 1) * length));
  else
    metric("diag_rerun_cycles", span[1] - span[0]);
  return errors;
}

// Diagnostic table words answered 150 cycles late: each re-run window waits
// before its first shift, never between shifts, and the FIFO and DIAG_*
// registers are the model's
int test_diag_table_late(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = diag_spec(12, 2, 6, t.seed, rng);
  finish_records(spec, rng);
  if (!pick_fault(spec, rng, {Fault::STUCK0, Fault::STUCK1}, kNumChains, 2, 16))
    return setup_error("no stuck-at fault found that fails");
  print_faults(spec);
  long long span[2] = {0, 0};
  int errors = 0;
  for (int late = 0; late < 2; ++late) {
    Harness run(t.argc, t.argv, t.seed, faulty(spec));
    run.record_shift_windows = true;
    for (const auto& record : spec.records)
      for (size_t word = 0; late && word < record.diag_table.size(); ++word)
        run.otp.latency_of[record.diag_addr + uint32_t(word)] = 150;
    RunPrediction p = run_diag(run, spec);
    expect_eq(run, "model result", p.result, kResultFail);
    if (!p.diag_run) run.error("test setup: the model re-runs no interval");
    // A window cut at a slot boundary for a re-run runs on into the re-run's
    // first window without a capture, so one pause per re-run is allowed
    int paused = 0;
    for (const ShiftWindow& window : run.shift_windows)
      if (window.last_shift_cycle - window.first_shift_cycle != 4ull * uint64_t(window.shifts - 1))
        ++paused;
    std::printf("%d windows with a pause between shifts, %zu re-runs\n", paused,
                p.diag_rerun_windows.size());
    if (paused > int(p.diag_rerun_windows.size()))
      run.error("a window paused between its shifts other than at a re-run's stop");
    span[late] = (long long)(run.last_shift_cycle - run.first_shift_cycle);
    errors += run.errors();
  }
  std::printf("first to last shift %lld cycles with the table on time, %lld late\n", span[0],
              span[1]);
  if (span[1] <= span[0]) {
    std::printf("ERROR no window waited for its late diagnostic word\n");
    ++errors;
  }
  return errors;
}

const bool registered = register_tests({
    {"diag_stuck", test_diag_stuck},
    {"diag_two_faults", test_diag_two_faults},
    {"diag_transition", test_diag_transition},
    {"diag_overflow", test_diag_overflow},
    {"diag_fifo_live", test_diag_fifo_live},
    {"diag_no_table", test_diag_no_table},
    {"diag_abort_rerun", test_diag_abort_rerun},
    {"diag_abort_rerun_l1", test_diag_abort_rerun_l1},
    {"diag_rerun_p1", test_diag_rerun_p1},
    {"diag_table_uncorrectable", test_diag_table_uncorrectable},
    {"diag_droop", test_diag_droop},
    {"diag_clean", test_diag_clean},
    {"diag_stop_on_fail", test_diag_stop_on_fail},
    {"diag_result_same", test_diag_result_same},
    {"diag_cost", test_diag_cost},
    {"diag_table_late", test_diag_table_late},
});

}  // namespace

}  // namespace uvl
