// Probes of the run-status check, the tp_en change rule and STATUS after a sequencer fault
#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "seq_probe.h"
#include "tests.h"

namespace uvl {

namespace {

// First cycle with the error pair at (1, 0), and any later return to (0, 1)
struct PairWatch {
  uint64_t set_cycle = 0;
  uint64_t dropped_cycle = 0;

  void step(Harness& h) {
    bool error = h.safe_err_p() && !h.safe_err_n();
    if (error && !set_cycle) set_cycle = h.cycle();
    if (set_cycle && !error && !dropped_cycle) dropped_cycle = h.cycle();
  }
};

void print_log(const char* when, const Log& log) {
  std::printf("%s: RESULT 0x%02x CAUSE 0x%06x STATUS 0x%08x\n", when, log.result, log.cause,
              log.status);
}

// A BIST fault with no run: logged with its cause, the error set, START
// blocked, and no quiesce or handoff
void expect_idle_fault(Harness& h, uint32_t cause) {
  Log log = read_log(h);
  print_log("after the fault", log);
  expect_eq(h, "RESULT", result_code(log.result), kResultBistFault);
  expect_eq(h, "RESULT.ERROR", (log.result >> 4) & 1, 1);
  expect_eq(h, "CAUSE bit", log.cause & cause, cause);
  expect_eq(h, "abort causes", log.cause & kAbortCauses, 0);
  expect_eq(h, "STATUS.ERROR", (log.status >> 16) & 1, 1);
  expect_eq(h, "STATUS.START_BLOCKED", log.status & kStatusStartBlocked, kStatusStartBlocked);
  expect_error_pair(h, true);
  if (!h.apb(true, kRegCtrl, kCtrlStart).slverr) h.error("START accepted with the fault logged");
  expect_eq(h, "q_reqn falls", h.quiesce_count, 0);
  expect_eq(h, "clamp_en rises", h.clamp_rise_count, 0);
  expect_eq(h, "rh_req rises", h.rh_req_rise_count, 0);
}

// Once the report is right again nothing holds cause 20, so LOG_CLEAR
// empties the log and a fault-free run passes
void expect_clear_and_run(Harness& h, RunSpec& spec) {
  if (h.apb(true, kRegCtrl, kCtrlLogClear).slverr) h.error("LOG_CLEAR refused");
  h.ticks(64);
  Log log = read_log(h);
  print_log("after LOG_CLEAR", log);
  expect_eq(h, "RESULT after LOG_CLEAR", result_code(log.result), kResultBistFault);
  expect_eq(h, "CAUSE after LOG_CLEAR", log.cause, kCauseRunStatus);
  expect_eq(h, "STATUS.ERROR after LOG_CLEAR", log.status & kStatusError, kStatusError);
  expect_error_pair(h, true);
  if (!h.apb(true, kRegCtrl, kCtrlStart).slverr) h.error("START accepted with cause 20 held");
  h.ticks(16);
  expect_eq(h, "clamp_en rises", h.clamp_rise_count, 0);

  std::printf("--- rst_n, then a fault-free run\n");
  h.clear_upset();
  h.power_on_reset();
  configure(h, spec);
  log = read_log(h);
  expect_eq(h, "CAUSE after rst_n", log.cause, 0);
  expect_error_pair(h, false);
  RunPrediction p = run_and_check(h, spec, false);
  expect_eq(h, "model result", p.result, kResultPass);
}

// Report bit held against the idle state for a few cycles with no run.
// With clear_after the report is right again before LOG_CLEAR, which logs
// cause 20 again because it holds until rst_n. After rst_n a fault-free run
// must pass.
int run_report_idle(const TestContext& t, int bit, int cycles, bool clear_after) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(16, 2, 4, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  ReportForce report(h);
  if (!report.found()) return h.errors();
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  h.ticks(64);
  Log log = read_log(h);
  expect_eq(h, "RESULT before the fault", log.result, 0);
  expect_eq(h, "CAUSE before the fault", log.cause, 0);
  if (!seq_idle(h)) h.error("test setup: sequencer not idle before the fault");

  h.mark_upset();
  std::printf("report bit %d held at 1 for %d cycles from cycle %llu\n", bit, cycles,
              (unsigned long long)h.cycle());
  report.force(bit, true);
  h.ticks(cycles);
  report.release();
  h.ticks(64);
  std::vector<uint32_t> words;
  h.read_signal(kSeqRunReport, words);
  std::printf("report after the release 0x%08x, sequencer idle %d\n", words.empty() ? 0 : words[0],
              int(seq_idle(h)));
  expect_eq(h, "run and isolated bits after the release", words.empty() ? ~0u : words[0] >> 28, 0);
  expect_idle_fault(h, kCauseRunStatus);
  if (clear_after) expect_clear_and_run(h, spec);
  return h.errors();
}

// One cycle of the run bit with no run
int test_spec_report_pulse_idle(const TestContext& t) {
  return run_report_idle(t, kReportRunBit, 1, false);
}

// The isolated bit of the report with no run
int test_spec_report_isolated_idle(const TestContext& t) {
  return run_report_idle(t, kReportIsolatedBit, 8, false);
}

// The same one-cycle difference, then LOG_CLEAR with the report right again,
// and rst_n
int test_spec_report_pulse_clear(const TestContext& t) {
  return run_report_idle(t, kReportRunBit, 1, true);
}

// The run bit one edge late as the sequencer leaves idle at START. The
// ports answer slowly, so the fault falls into the quiesce and cancels it.
int test_spec_report_late_rise(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(16, 2, 4, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  for (QPortModel& port : h.qport) port.latency = 64;
  ReportForce report(h);
  if (!report.found()) return h.errors();
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);

  h.begin_run();
  h.start_apb(true, kRegCtrl, kCtrlStart);
  if (!h.wait_for([&] { return !seq_idle(h); }, 64, "the sequencer leaving idle"))
    return h.errors();
  uint64_t leave = h.cycle();
  h.mark_upset();
  report.force(kReportRunBit, false);
  h.ticks(2);
  report.release();
  std::printf("state left idle at edge %llu, report held low until edge %llu\n",
              (unsigned long long)leave, (unsigned long long)h.cycle());
  while (!h.apb_done()) h.tick();
  if (h.apb_last().slverr) h.error("START refused");

  h.wait_run_end(20000);
  h.ticks(16);
  Log log = read_log(h);
  print_log("after the run", log);
  expect_eq(h, "RESULT", result_code(log.result), kResultBistFault);
  expect_eq(h, "CAUSE bit 20", log.cause & kCauseRunStatus, kCauseRunStatus);
  expect_eq(h, "abort causes", log.cause & kAbortCauses, 0);
  expect_eq(h, "clamp_en rises", h.clamp_rise_count, 0);
  expect_eq(h, "rh_req rises", h.rh_req_rise_count, 0);
  expect_idle_outputs(h);
  expect_error_pair(h, true);
  return h.errors();
}

// The run bit one edge late as the sequencer returns to idle at the end of
// a fault-free run
int test_spec_report_late_fall(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int length = 16;
  RunSpec spec = basic_spec(length, 2, 4, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  ReportForce report(h);
  if (!report.found()) return h.errors();
  begin(h, spec);
  if (!h.wait_for([&] { return !seq_idle(h); }, 4096, "the sequencer leaving idle"))
    return h.errors();
  if (!h.wait_for([&] { return h.shifts_this_run > 0; }, 20000, "first shift")) return h.errors();

  uint64_t deadline = h.cycle() + 200000;
  while (!seq_idle(h) && h.cycle() < deadline) h.tick();
  if (!seq_idle(h)) {
    h.error("the sequencer never returned to idle");
    return h.errors();
  }
  uint64_t back = h.cycle();
  h.mark_upset();
  report.force(kReportRunBit, true);
  h.ticks(2);
  report.release();
  std::printf("state back in idle at edge %llu, report held high until edge %llu\n",
              (unsigned long long)back, (unsigned long long)h.cycle());

  // The fault may fall just before RESULT leaves running, so the safe state
  // is allowed here as well as a fault logged with no run
  h.ticks(1024);
  Log log = read_log(h);
  print_log("1024 cycles later", log);
  std::printf("rh_req rises %llu, rh_req %d, clamp_en %d\n",
              (unsigned long long)h.rh_req_rise_count, int(h.rh_req()), int(h.clamp_en()));
  expect_eq(h, "RESULT", result_code(log.result), kResultBistFault);
  expect_eq(h, "RESULT.ERROR", (log.result >> 4) & 1, 1);
  expect_eq(h, "CAUSE bit 20", log.cause & kCauseRunStatus, kCauseRunStatus);
  expect_eq(h, "CAUSE mismatch", log.cause & kCauseMismatch, 0);
  expect_eq(h, "STATUS.ERROR", log.status & kStatusError, kStatusError);
  expect_error_pair(h, true);
  if (h.rh_req_rise_count > 1 && !(h.rh_req() && h.clamp_en()))
    h.error("a second rh_req rise that is not the safe state");
  return h.errors();
}

// STATUS and RESULT from a sequencer stuck in idle in mid-run to the safe
// state: ISOLATED follows the idle sequencer's report and RUN_ACTIVE stays 1.
// Reads alternate between STATUS and RESULT from offset cycles after the
// upset, so four runs read each at every edge.
struct WindowRead {
  uint64_t setup_edge;
  uint32_t addr;
  uint32_t rdata;
};

struct WindowFindings {
  bool status_at_pair_set = false;
  bool result_before_decision = false;
};

int run_fault_window(const TestContext& t, int offset, WindowFindings& found) {
  std::mt19937_64 rng(t.seed);
  const int length = 16, patterns = 4;
  RunSpec spec = basic_spec(length, 2, patterns, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  if (h.signal_width(kSeqState) != kSeqStateWidth || !h.signal_exists(kGuardExitOrder)) {
    h.error("test setup: the sequencer's state or the guard's exit order not found");
    return h.errors();
  }
  begin(h, spec);
  if (!h.wait_for([&] { return h.shifts_this_run >= uint64_t(length + length / 2); }, 20000,
                  "second window"))
    return h.errors();

  h.mark_upset();
  for (int bit = 0; bit < kSeqStateWidth; ++bit)
    if (!h.hold_bit(kSeqState, bit, bit == kSeqIdleBit))
      h.error("could not hold the sequencer's state");
  const uint64_t upset = h.cycle();

  uint64_t detection = 0;
  PairWatch pair;
  h.cycle_watch = [&] {
    pair.step(h);
    if (!detection && (bit_of_signal(h, kGuardExitOrder, 0) || pair.set_cycle))
      detection = h.cycle();
  };
  h.ticks(offset);
  std::vector<WindowRead> reads;
  while (!h.rh_req_rise_count || h.cycle() < h.rh_req_rise_cycle + 64) {
    if (h.cycle() > upset + 8192) {
      h.error("no rh_req within 8192 cycles of the upset");
      h.cycle_watch = nullptr;
      return h.errors();
    }
    uint32_t addr = reads.size() % 2 ? kRegResult : kRegStatus;
    uint64_t setup = h.cycle();
    ApbResult answer = h.apb(false, addr, 0);
    reads.push_back(WindowRead{setup, addr, answer.rdata});
  }
  h.cycle_watch = nullptr;
  const uint64_t decision = h.rh_req_rise_cycle - 1;
  std::printf("upset after edge %llu, detection at %llu, error pair at %llu, decision at %llu\n",
              (unsigned long long)upset, (unsigned long long)detection,
              (unsigned long long)pair.set_cycle, (unsigned long long)decision);
  if (!detection || !pair.set_cycle || pair.set_cycle > decision) {
    h.error("test setup: the error pair was not set before the decision");
    return h.errors();
  }

  // The sequencer's report is low one edge after the state is idle
  const uint64_t report_low = std::max(detection, upset + 1);
  int wrong = 0;
  auto complain = [&](const WindowRead& read, const std::string& rule) {
    if (!wrong++)
      h.error(std::string(read.addr == kRegStatus ? "STATUS " : "RESULT ") + hex(read.rdata) +
              " read with setup after edge " + std::to_string(read.setup_edge) + ": " + rule);
  };
  // STATUS.ISOLATED shows the sequencer's report until the decision, and
  // STATUS.RUN_ACTIVE the run lock, which holds from START to rst_n
  const RegisterModel regs = configured_model(spec);
  const uint32_t lock = regs.status_flags() & kStatusRunActive;
  bool result_fault_seen = false;
  uint32_t last_result = kResultRunning;
  for (const WindowRead& read : reads) {
    if (read.setup_edge >= decision) break;
    if (read.addr == kRegStatus) {
      if (read.setup_edge == pair.set_cycle) found.status_at_pair_set = true;
      if (read.setup_edge >= pair.set_cycle && !(read.rdata & kStatusError))
        complain(read, "STATUS.ERROR 0 with the error pair at (1, 0)");
      if (read.setup_edge > report_low && (read.rdata & kStatusIsolated))
        complain(read, "ISOLATED set before the decision with the sequencer idle");
      if ((read.rdata & kStatusRunActive) != lock)
        complain(read, "RUN_ACTIVE not the run lock's before the decision");
    } else if (read.setup_edge > detection) {
      uint32_t result = result_code(read.rdata);
      if (result != kResultRunning && result != kResultBistFault)
        complain(read, "RESULT neither running nor BIST fault");
      if (result_fault_seen && result != kResultBistFault)
        complain(read, "RESULT left BIST fault before the decision");
      result_fault_seen = result_fault_seen || result == kResultBistFault;
      last_result = result;
      if (read.setup_edge + 4 >= decision) found.result_before_decision = true;
    }
  }
  std::printf("last RESULT read before the decision: %u\n", last_result);
  if (last_result != kResultBistFault)
    h.error("RESULT not BIST fault before the decision with the sequencer stuck in idle");
  if (wrong) h.error(std::to_string(wrong) + " reads wrong");
  if (pair.dropped_cycle) h.error("error pair back at (0, 1) after it was set");
  h.release_bits();
  return h.errors();
}

int test_spec_fault_window(const TestContext& t) {
  int errors = 0;
  WindowFindings found;
  for (int offset = 0; offset < 4; ++offset) {
    std::printf("--- reads from %d cycles after the upset\n", offset);
    errors += run_fault_window(t, offset, found);
  }
  if (!found.status_at_pair_set) {
    std::printf("ERROR: test setup: no STATUS read set up in the error pair's first cycle\n");
    ++errors;
  }
  if (!found.result_before_decision) {
    std::printf("ERROR: test setup: no RESULT read in the last cycles before the decision\n");
    ++errors;
  }
  return errors;
}

// The sequencer's state stuck at idle near the end of a fault-free run, in
// the flush window or in the hold after it, before the exit has started.
// Every interval has passed by then, but the exit has not ended, so RESULT
// must never read pass or complete. Polls RESULT until the block has held
// rh_req high for a while, as the safe state does.
int run_idle_at_end(const TestContext& t, bool in_hold) {
  std::mt19937_64 rng(t.seed);
  const int length = 16, intervals = 2, patterns = 4;
  RunSpec spec = basic_spec(length, intervals, patterns, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  if (h.signal_width(kSeqState) != kSeqStateWidth) {
    h.error("test setup: the sequencer's state not found");
    return h.errors();
  }
  begin(h, spec);
  const uint64_t last_window = uint64_t(intervals * patterns * length);
  const uint64_t target = in_hold ? last_window + length : last_window + length / 2;
  if (!h.wait_for([&] { return h.shifts_this_run >= target; }, 40000, "the flush window"))
    return h.errors();
  if (in_hold) h.ticks(8);
  if (h.rh_req_rise_count || seq_idle(h)) {
    h.error("test setup: the exit has started before the upset");
    return h.errors();
  }
  h.mark_upset();
  for (int bit = 0; bit < kSeqStateWidth; ++bit)
    if (!h.hold_bit(kSeqState, bit, bit == kSeqIdleBit))
      h.error("could not hold the sequencer's state");
  const uint64_t upset = h.cycle();
  std::printf("state held at idle from cycle %llu, %llu shifts in the run\n",
              (unsigned long long)upset, (unsigned long long)h.shifts_this_run);

  const uint64_t limit = upset + uint64_t(spec.wdog_progress) + 2048;
  uint32_t last = ~0u;
  int passes = 0;
  while (h.cycle() < limit && !(h.rh_req_rise_count && h.cycle() > h.rh_req_rise_cycle + 256)) {
    uint64_t setup = h.cycle();
    uint32_t result = h.read(kRegResult);
    if (result != last)
      std::printf("RESULT 0x%02x from the read set up after edge %llu\n", result,
                  (unsigned long long)setup);
    last = result;
    if (result_code(result) == kResultPass || result_code(result) == kResultComplete) {
      if (!passes++)
        h.error("RESULT reads " + std::to_string(result_code(result)) + " at cycle " +
                std::to_string(setup) + " with the exit not ended");
    }
  }
  std::printf("rh_req rises %llu, first at %llu, rh_req %d, clamp_en %d\n",
              (unsigned long long)h.rh_req_rise_count, (unsigned long long)h.rh_req_rise_cycle,
              int(h.rh_req()), int(h.clamp_en()));
  if (!h.rh_req_rise_count) h.error("no rh_req after the upset");
  Log log = read_log(h);
  print_log("at the end", log);
  expect_eq(h, "RESULT", result_code(log.result), kResultBistFault);
  expect_eq(h, "STATUS.ERROR", log.status & kStatusError, kStatusError);
  expect_error_pair(h, true);
  if (passes) h.error(std::to_string(passes) + " reads of pass or complete");
  h.release_bits();
  return h.errors();
}

int test_spec_idle_in_flush(const TestContext& t) { return run_idle_at_end(t, false); }
int test_spec_idle_in_hold(const TestContext& t) { return run_idle_at_end(t, true); }

// A BIST fault in a run: the exit within 256 cycles, then the log
void expect_fault_exit(Harness& h, uint32_t cause, uint64_t fault_cycle) {
  if (!h.wait_for([&] { return h.rh_req_rise_count > 0; }, 4096, "rh_req after the fault")) return;
  long long cycles = (long long)(h.rh_req_rise_cycle - fault_cycle);
  std::printf("fault at cycle %llu, rh_req at %llu\n", (unsigned long long)fault_cycle,
              (unsigned long long)h.rh_req_rise_cycle);
  metric("bist_fault_to_rh_req_cycles", cycles);
  if (cycles > (long long)kHandoffBound) h.error("BIST fault to rh_req over 256 cycles");
  if (!h.wait_for([&] { return !h.rh_req() && !h.clamp_en(); }, 200000, "the end of the exit"))
    return;
  h.ticks(256);
  Log log = read_log(h);
  print_log("after the exit", log);
  expect_eq(h, "RESULT", result_code(log.result), kResultBistFault);
  expect_eq(h, "RESULT.ERROR", (log.result >> 4) & 1, 1);
  expect_eq(h, "CAUSE bit", log.cause & cause, cause);
  expect_eq(h, "abort causes", log.cause & kAbortCauses, 0);
  expect_eq(h, "rh_req rises", h.rh_req_rise_count, 1);
  if (!h.handoff_done) h.error("reset handoff did not complete");
  expect_idle_outputs(h);
  expect_error_pair(h, true);
}

// Moves a commit one edge late: the word on tp_en and the sequencer's commit
// strobe go back to what they were before the commit edge, and come one
// edge later. The guard's copy of the word then agrees with tp_en, so only
// the check of the change edge can see the fault.
bool move_commit_late(Harness& h, uint16_t before, uint16_t word) {
  h.tp_monitor.tp_en_forced = true;
  h.mark_upset();
  bool done = h.write_signal(kSeqTpFlop, {before}) && h.write_signal(kSeqTpCommitFlop, {0u});
  h.tick();
  done = done && h.write_signal(kSeqTpFlop, {word}) && h.write_signal(kSeqTpCommitFlop, {1u});
  if (!done) h.error("could not write the tp_en flop or its commit strobe");
  return done;
}

bool tp_flops_found(Harness& h) {
  if (h.signal_exists(kSeqTpFlop) && h.signal_exists(kSeqTpCommitFlop)) return true;
  h.error(std::string("test setup: ") + kSeqTpFlop + " or its commit strobe not found");
  return false;
}

// Report bit held low in mid-window for a few cycles: cause 20 and the exit
int run_report_in_run(const TestContext& t, int bit, int cycles) {
  std::mt19937_64 rng(t.seed);
  const int length = 16;
  RunSpec spec = basic_spec(length, 2, 4, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  ReportForce report(h);
  if (!report.found()) return h.errors();
  begin(h, spec);
  if (!h.wait_for([&] { return h.shifts_this_run >= uint64_t(length + length / 2); }, 20000,
                  "second window"))
    return h.errors();
  const uint64_t fault = h.cycle();
  h.mark_upset();
  std::printf("report bit %d held at 0 for %d cycles from cycle %llu\n", bit, cycles,
              (unsigned long long)fault);
  report.force(bit, false);
  h.ticks(cycles);
  report.release();
  expect_fault_exit(h, kCauseRunStatus, fault);
  return h.errors();
}

int test_spec_report_run_pulse_low(const TestContext& t) {
  return run_report_in_run(t, kReportRunBit, 1);
}
int test_spec_report_isolated_low(const TestContext& t) {
  return run_report_in_run(t, kReportIsolatedBit, 8);
}

// The commit of interval 0's word in its first replay (a retry, or with
// rerun the diagnostic re-run) moved one edge late
int run_replay_commit_late(const TestContext& t, bool rerun) {
  std::mt19937_64 rng(t.seed);
  const int intervals = 3, patterns = 4, length = 16;
  RunSpec spec = basic_spec(length, intervals, patterns, t.seed);
  spec.cfg.diag_en = rerun;
  spec.cfg.retry_limit = rerun ? 0 : 1;
  make_records(spec, rng);
  if (rerun) {
    good_diag_table(spec.cfg, spec.records, spec.part);
    place_tables(spec.records);
  }
  RunPrediction p;
  bool replayed = false;
  for (int attempt = 0; attempt < 400 && !replayed; ++attempt) {
    Fault fault{Fault::Kind(rng() % 2), int(rng() % kNumChains), int(rng() % length), 0, 1 << 30};
    if (bit_of(spec.records[0].mask, fault.chain)) continue;
    spec.faults = {fault};
    p = predict(spec.cfg, spec.records, faulty(spec));
    replayed = p.result == kResultFail &&
               (rerun ? (p.diag_run & 1) && !p.x_reached_diag : p.retries[0] == 1);
  }
  if (!replayed) {
    std::printf("ERROR test setup: no fault gives a replay of interval 0\n");
    return 1;
  }
  std::vector<uint16_t> words = changing_words(intervals, rng);
  for (int i = 0; i < intervals; ++i) spec.records[size_t(i)].tp_word = words[size_t(i)];
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  if (!tp_flops_found(h)) return h.errors();
  begin(h, spec);

  // Interval 0's word, interval 1's from the boundary window, then interval
  // 0's again at the replay's commit edge
  int step = 0;
  uint64_t deadline = h.cycle() + 400000;
  while (h.cycle() < deadline && !h.rh_req_rise_count) {
    h.tick();
    uint16_t word = h.tp_en();
    if (step == 0 && word == words[0]) step = 1;
    if (step == 1 && word == words[1]) step = 2;
    if (step == 2 && word == words[0]) break;
  }
  if (step != 2 || h.tp_en() != words[0]) {
    h.error("test setup: the replay's commit of interval 0's word was not seen");
    return h.errors();
  }
  uint64_t commit = h.cycle();
  std::printf("words 0x%04x 0x%04x 0x%04x, %s commit at edge %llu moved to the next edge\n",
              words[0], words[1], words[2], rerun ? "re-run" : "retry",
              (unsigned long long)commit);
  if (!move_commit_late(h, words[1], words[0])) return h.errors();
  expect_fault_exit(h, kCauseTestPoint, commit + 1);
  return h.errors();
}

int test_spec_tp_retry_late(const TestContext& t) { return run_replay_commit_late(t, false); }
int test_spec_tp_rerun_late(const TestContext& t) { return run_replay_commit_late(t, true); }

// The run's first commit moved one edge late, or one edge early. The early
// case takes the commit edge from a first run of the same seed.
uint64_t first_commit_edge(const TestContext& t, const RunSpec& spec) {
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  begin(h, spec);
  h.wait_for([&] { return h.tp_en() != 0; }, 20000, "the first commit");
  return h.tp_en() ? h.cycle() : 0;
}

int run_first_commit(const TestContext& t, bool late) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(16, 2, 4, t.seed);
  make_records(spec, rng);
  std::vector<uint16_t> words = changing_words(2, rng);
  for (size_t i = 0; i < words.size(); ++i) spec.records[i].tp_word = words[i];
  uint64_t planned = late ? 0 : first_commit_edge(t, spec);
  if (!late && !planned) {
    std::printf("ERROR test setup: no first commit in the reference run\n");
    return 1;
  }
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  if (!tp_flops_found(h)) return h.errors();
  begin(h, spec);

  uint64_t fault_edge = 0;
  if (late) {
    if (!h.wait_for([&] { return h.tp_en() != 0; }, 20000, "the first commit")) return h.errors();
    expect_eq(h, "first word", h.tp_en(), words[0]);
    fault_edge = h.cycle() + 1;
    std::printf("first commit at edge %llu moved to the next edge\n",
                (unsigned long long)h.cycle());
    if (!move_commit_late(h, 0, words[0])) return h.errors();
  } else {
    // The word is written after the edge before the commit edge, and again
    // after every edge up to it
    if (planned <= h.cycle() + 1) {
      h.error("test setup: the first commit edge has passed");
      return h.errors();
    }
    h.ticks(int(planned - 1 - h.cycle()));
    if (h.tp_en() != 0 || !h.scan_en()) {
      h.error("test setup: the run differs from the reference run before its first commit");
      return h.errors();
    }
    fault_edge = h.cycle();
    std::printf("first commit at edge %llu in the reference run, word written at edge %llu\n",
                (unsigned long long)planned, (unsigned long long)fault_edge);
    h.tp_monitor.tp_en_forced = true;
    h.mark_upset();
    if (!h.write_signal(kSeqTpFlop, {words[0]}) || !h.write_signal(kSeqTpCommitFlop, {1u}))
      h.error("could not write the tp_en flop or its commit strobe");
    while (h.cycle() < planned) {
      h.tick();
      h.write_signal(kSeqTpFlop, {words[0]});
    }
  }
  expect_fault_exit(h, kCauseTestPoint, fault_edge);
  return h.errors();
}

int test_spec_tp_first_late(const TestContext& t) { return run_first_commit(t, true); }
int test_spec_tp_first_early(const TestContext& t) { return run_first_commit(t, false); }

// ABORT in mid-shift with the sequencer's state register frozen, so that no
// exit step follows and the self-check forces the safe state. tp_en keeps
// the interval's word until the edge at which rh_req rises and is zero from
// that edge on, and the clear there is no cause 19.
int test_spec_tp_safe_clear(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int length = 16, patterns = 4;
  RunSpec spec = basic_spec(length, 2, patterns, t.seed);
  make_records(spec, rng);
  std::vector<uint16_t> words = changing_words(2, rng);
  for (size_t i = 0; i < words.size(); ++i) spec.records[i].tp_word = words[i];
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  if (h.signal_width(kSeqState) != kSeqStateWidth) {
    h.error("test setup: the sequencer's state not found");
    return h.errors();
  }
  begin(h, spec);
  if (!h.wait_for([&] { return h.shifts_this_run >= uint64_t(length + length / 2); }, 20000,
                  "second window"))
    return h.errors();
  expect_eq(h, "tp_en in the second window", h.tp_en(), words[0]);

  // Freeze the state, then ABORT
  std::vector<uint32_t> state;
  if (!h.read_signal(kSeqState, state) || state.empty()) {
    h.error("could not read the sequencer's state");
    return h.errors();
  }
  h.mark_upset();
  for (int bit = 0; bit < kSeqStateWidth; ++bit)
    if (!h.hold_bit(kSeqState, bit, state[0] >> bit & 1))
      h.error("could not hold the sequencer's state");
  std::vector<TpChange> changes;
  uint16_t last_word = h.tp_en();
  h.cycle_watch = [&] {
    if (h.tp_en() == last_word) return;
    last_word = h.tp_en();
    changes.push_back(TpChange{h.cycle(), last_word});
  };
  const uint64_t abort_setup = h.cycle();
  if (h.apb(true, kRegCtrl, kCtrlAbort).slverr) h.error("ABORT refused");
  if (!h.wait_for([&] { return h.rh_req_rise_count > 0; }, 4096, "rh_req after the ABORT")) {
    h.cycle_watch = nullptr;
    return h.errors();
  }
  const uint64_t rise = h.rh_req_rise_cycle;
  h.ticks(512);
  h.cycle_watch = nullptr;
  std::printf("state 0x%03x frozen and ABORT set up after edge %llu, rh_req at %llu\n", state[0],
              (unsigned long long)abort_setup, (unsigned long long)rise);
  if (rise - abort_setup > kHandoffBound) h.error("ABORT to rh_req over 256 cycles");
  if (!h.rh_req() || !h.clamp_en())
    h.error("test setup: the frozen sequencer did not end in the safe state");

  std::string text;
  for (const TpChange& change : changes)
    text += " " + hex(change.word) + "@" + std::to_string(change.cycle);
  std::printf("tp_en changes from the ABORT on:%s\n", text.c_str());
  if (changes.size() != 1 || changes[0].word != 0 || changes[0].cycle != rise)
    h.error("tp_en must hold its word until the rise of rh_req and clear at that edge");
  expect_eq(h, "tp_en in the safe state", h.tp_en(), 0);

  Log log = read_log(h);
  print_log("in the safe state", log);
  expect_eq(h, "RESULT", result_code(log.result), kResultAborted);
  expect_eq(h, "CAUSE bit 1", log.cause & kCauseAbort, kCauseAbort);
  expect_eq(h, "CAUSE bit 14", log.cause & kCauseCountMismatch, kCauseCountMismatch);
  expect_eq(h, "CAUSE bit 19", log.cause & kCauseTestPoint, 0);
  expect_error_pair(h, true);
  h.release_bits();
  return h.errors();
}

const bool registered = register_tests({
    {"spec_report_pulse_idle", test_spec_report_pulse_idle},
    {"spec_report_isolated_idle", test_spec_report_isolated_idle},
    {"spec_report_pulse_clear", test_spec_report_pulse_clear},
    {"spec_report_late_rise", test_spec_report_late_rise},
    {"spec_report_late_fall", test_spec_report_late_fall},
    {"spec_report_run_pulse_low", test_spec_report_run_pulse_low},
    {"spec_report_isolated_low", test_spec_report_isolated_low},
    {"spec_fault_window", test_spec_fault_window},
    {"spec_idle_in_flush", test_spec_idle_in_flush},
    {"spec_idle_in_hold", test_spec_idle_in_hold},
    {"spec_tp_retry_late", test_spec_tp_retry_late},
    {"spec_tp_rerun_late", test_spec_tp_rerun_late},
    {"spec_tp_first_late", test_spec_tp_first_late},
    {"spec_tp_first_early", test_spec_tp_first_early},
    {"spec_tp_safe_clear", test_spec_tp_safe_clear},
});

}  // namespace

}  // namespace uvl
