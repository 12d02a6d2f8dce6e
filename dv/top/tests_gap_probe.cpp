// LOG_CLEAR before the safe-state decision, and test-point commits that the sequencer leaves out
#include <cstdio>
#include <string>
#include <vector>

#include "seq_probe.h"
#include "tests.h"

namespace uvl {

namespace {

constexpr uint32_t kReportRunBits = 3u << (kReportWidth - 2);

bool pair_says_error(Harness& h) { return h.safe_err_p() && !h.safe_err_n(); }

bool reads_pass_or_fail(uint32_t result) {
  uint32_t code = result_code(result);
  return code == kResultPass || code == kResultIntermittent || code == kResultFail ||
         code == kResultComplete;
}

// Register view of the log, for the model's LOG_CLEAR
LogImage log_image(uint32_t result, uint32_t cause, uint32_t status) {
  LogImage log;
  log.result = int(result_code(result));
  log.cause = cause;
  log.error = (status & kStatusError) != 0;
  return log;
}

void expect_log(Harness& h, const char* when, uint32_t result, uint32_t cause, uint32_t status,
                const LogImage& expected) {
  std::string prefix(when);
  expect_eq(h, (prefix + ": RESULT").c_str(), result_code(result), uint32_t(expected.result));
  expect_eq(h, (prefix + ": CAUSE").c_str(), cause, expected.cause);
  expect_eq(h, (prefix + ": STATUS.ERROR").c_str(), (status >> 16) & 1, expected.error);
}

// Sequencer stuck in idle in the second window of a two-interval run
struct IdleFault {
  uint64_t upset = 0;
  uint64_t ended = 0;  // setup edge of the first RESULT read of BIST fault
  uint64_t rise = 0;
  uint64_t clear_setup = 0;
};

// With idle_report the run and isolation bits of the sequencer's report are
// forced to 0 in the same cycle, so the report agrees with the idle state and
// no cause 20 is logged beside the fault.
bool hold_seq_idle(Harness& h, bool idle_report) {
  h.mark_upset();
  for (int bit = 0; bit < kSeqStateWidth; ++bit)
    if (!h.hold_bit(kSeqState, bit, bit == 0)) {
      h.error("could not hold the sequencer's state");
      return false;
    }
  if (!idle_report) return true;
  return ReportForce(h).force_bits(kReportRunBits, false);
}

// With clear_at zero the run has no LOG_CLEAR and gives the timing. Otherwise
// LOG_CLEAR has its setup phase after edge clear_at, which must fall between
// the end of the run and the safe-state decision, followed by a START.
int run_idle_fault(const TestContext& t, bool idle_report, uint64_t clear_at, IdleFault& seen) {
  std::mt19937_64 rng(t.seed);
  const int length = 16, patterns = 4;
  RunSpec spec = basic_spec(length, 2, patterns, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  if (h.signal_width(kSeqState) != kSeqStateWidth ||
      (idle_report && (h.signal_width(kSeqRunReport) != kReportWidth ||
                       !h.signal_exists(std::string(kSeqRunReport) + "__VforceEn")))) {
    h.error(std::string("test setup: ") + kSeqState + " or " + kSeqRunReport +
            " with its force controls not found");
    return h.errors();
  }
  begin(h, spec);
  if (!h.wait_for([&] { return h.shifts_this_run >= uint64_t(length + length / 2); }, 20000,
                  "second window"))
    return h.errors();
  expect_eq(h, "STATUS flags before the upset",
            h.read(kRegStatus) & (kStatusRunActive | kStatusIsolated | kStatusError),
            kStatusRunActive | kStatusIsolated);

  uint64_t pair_set = 0, pair_dropped = 0;
  h.cycle_watch = [&] {
    bool error = pair_says_error(h);
    if (error && !pair_set) pair_set = h.cycle();
    if (pair_set && !error && !pair_dropped) pair_dropped = h.cycle();
  };
  if (!hold_seq_idle(h, idle_report)) return h.errors();
  seen.upset = h.cycle();

  // Run end in the guard's view
  uint32_t result = 0;
  while (!h.rh_req_rise_count && h.cycle() < seen.upset + 512) {
    uint64_t setup = h.cycle();
    result = h.read(kRegResult);
    if (result_code(result) != kResultRunning) {
      seen.ended = setup;
      break;
    }
  }
  if (!seen.ended || h.rh_req_rise_count) {
    h.error("test setup: RESULT still " + hex(result) + " at rh_req or 512 cycles after the upset");
    return h.errors();
  }
  expect_eq(h, "RESULT at the run end", result_code(result), kResultBistFault);
  expect_eq(h, "clamp_en at the run end", h.clamp_en(), 1);

  uint32_t cause_before = 0, status_before = 0, result_after = 0, cause_after = 0,
           status_after = 0;
  ApbResult clear{}, restart{};
  uint64_t quiesces = h.quiesce_count;
  if (clear_at) {
    if (h.cycle() + 6 > clear_at) {
      h.error("test setup: run end after edge " + std::to_string(h.cycle()) +
              " too late for a LOG_CLEAR after edge " + std::to_string(clear_at));
      return h.errors();
    }
    h.ticks(int(clear_at - 6 - h.cycle()));
    result = h.read(kRegResult);
    cause_before = h.read(kRegCause);
    status_before = h.read(kRegStatus);
    seen.clear_setup = h.cycle();
    clear = h.apb(true, kRegCtrl, kCtrlLogClear);
    cause_after = h.read(kRegCause);
    result_after = h.read(kRegResult);
    status_after = h.read(kRegStatus);
    restart = h.apb(true, kRegCtrl, kCtrlStart);
  }

  if (!h.wait_for([&] { return h.rh_req_rise_count > 0; }, 4096, "rh_req after the upset"))
    return h.errors();
  seen.rise = h.rh_req_rise_cycle;
  h.ticks(64);
  h.cycle_watch = nullptr;
  std::printf("upset after edge %llu, RESULT BIST fault from %llu, error pair at %llu, rh_req at "
              "%llu\n",
              (unsigned long long)seen.upset, (unsigned long long)seen.ended,
              (unsigned long long)pair_set, (unsigned long long)seen.rise);
  metric("bist_fault_to_rh_req_cycles", (long long)(seen.rise - seen.upset));
  if (seen.rise - seen.upset > kHandoffBound) h.error("sequencer fault to rh_req over 256 cycles");

  if (clear_at) {
    std::printf("before LOG_CLEAR: RESULT 0x%02x CAUSE 0x%06x STATUS 0x%08x\n", result,
                cause_before, status_before);
    std::printf("LOG_CLEAR setup after edge %llu, %s; after it: RESULT 0x%02x CAUSE 0x%06x "
                "STATUS 0x%08x; START %s\n",
                (unsigned long long)seen.clear_setup, clear.slverr ? "refused" : "accepted",
                result_after, cause_after, status_after, restart.slverr ? "refused" : "accepted");
    // The clear takes effect at the edge that ends its setup phase, and the
    // decision is one edge before rh_req rises
    if (seen.clear_setup + 1 >= seen.rise - 1)
      h.error("test setup: LOG_CLEAR at edge " + std::to_string(seen.clear_setup + 1) +
              " not before the decision at edge " + std::to_string(seen.rise - 1));
    // The run lock holds while the self-check counts, and LOG_CLEAR clears
    // only the diagnostic part of the log there
    RegisterModel regs = configured_model(spec);
    regs.set_phase(RunPhase::kSelfCheck);
    regs.set_log(log_image(result, cause_before, status_before));
    expect_eq(h, "STATUS flags before LOG_CLEAR", status_before & RegisterModel::kStatusFlagMask,
              regs.status_flags());
    expect_eq(h, "LOG_CLEAR accepted between the run end and the decision", !clear.slverr,
              regs.write(kSideApb, kRegCtrl, kCtrlLogClear));
    expect_log(h, "after LOG_CLEAR", result_after, cause_after & cause_before, status_after,
               regs.log());
    expect_eq(h, "STATUS flags after LOG_CLEAR", status_after & RegisterModel::kStatusFlagMask,
              regs.status_flags());
    if (cause_after & ~cause_before)
      std::printf("causes added after the clear 0x%06x\n", cause_after & ~cause_before);
    expect_eq(h, "START accepted after LOG_CLEAR before the decision", !restart.slverr,
              regs.write(kSideApb, kRegCtrl, kCtrlStart));
    expect_eq(h, "q_reqn falls after the START", h.quiesce_count, quiesces);
  }

  // Safe state
  Log log = read_log(h);
  std::printf("in the safe state: RESULT 0x%02x CAUSE 0x%06x STATUS 0x%08x\n", log.result,
              log.cause, log.status);
  if (!h.rh_req() || !h.clamp_en())
    h.error("test setup: no safe state (rh_req " + std::to_string(h.rh_req()) + ", clamp_en " +
            std::to_string(h.clamp_en()) + ")");
  expect_eq(h, "RESULT in the safe state", log.result & (kResultCodeMask | kResultError),
            kResultBistFault | kResultError);
  expect_eq(h, "CAUSE bit 14", log.cause & kCauseCountMismatch, kCauseCountMismatch);
  expect_eq(h, "abort causes", log.cause & kAbortCauses, 0);
  expect_eq(h, "rh_req rises", h.rh_req_rise_count, 1);
  expect_error_pair(h, true);
  if (!pair_set || pair_set > seen.rise) h.error("error pair not set by the rise of rh_req");
  if (pair_dropped)
    h.error("error pair back at (0, 1) at cycle " + std::to_string(pair_dropped));
  h.release_bits();
  if (idle_report) ReportForce(h).release();
  return h.errors();
}

// LOG_CLEAR right after the run end, midway to the decision and just before it
int run_log_clear_sweep(const TestContext& t, bool idle_report) {
  std::printf("--- timing run, no LOG_CLEAR\n");
  IdleFault timing;
  int errors = run_idle_fault(t, idle_report, 0, timing);
  if (errors || !timing.rise) return errors ? errors : 1;
  // The CAUSE read that follows the last clear has its setup two edges
  // before the decision, because the decision adds cause 14 again. A START
  // accepted after a clear at rise - 14 would restart the self-check's count
  // late enough to take rh_req past the bound.
  const uint64_t first = timing.ended + 8;
  const uint64_t last = timing.rise - 5;
  const uint64_t points[] = {first, (first + last) / 2, timing.rise - 14, last};
  for (uint64_t clear_at : points) {
    std::printf("--- LOG_CLEAR after edge %llu\n", (unsigned long long)clear_at);
    IdleFault run;
    errors += run_idle_fault(t, idle_report, clear_at, run);
    if (run.rise != timing.rise)
      std::printf("rh_req at %llu where the timing run had %llu\n", (unsigned long long)run.rise,
                  (unsigned long long)timing.rise);
  }
  return errors;
}

int test_gap_log_clear_seq_idle(const TestContext& t) { return run_log_clear_sweep(t, false); }
int test_gap_log_clear_idle_report(const TestContext& t) { return run_log_clear_sweep(t, true); }

// Control: after a run that ends in a fail, LOG_CLEAR clears the whole log
// and the next START is accepted
int test_gap_log_clear_after_run(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int length = 16;
  RunSpec spec = basic_spec(length, 2, 4, t.seed);
  make_records(spec, rng);
  for (int attempt = 0; attempt < 64; ++attempt) {
    Fault fault{Fault::Kind(rng() % 2), int(rng() % kNumChains), int(rng() % length), 0, 1 << 30};
    if (bit_of(spec.records[0].mask, fault.chain)) continue;
    spec.faults = {fault};
    if (predict(spec.cfg, spec.records, faulty(spec)).result == kResultFail) break;
  }
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  RunPrediction p = run_and_check(h, spec);
  expect_eq(h, "model result", p.result, kResultFail);

  Log before = read_log(h);
  uint64_t rises = h.rh_req_rise_count;
  ApbResult clear = h.apb(true, kRegCtrl, kCtrlLogClear);
  if (clear.slverr) h.error("LOG_CLEAR refused after the run");
  h.tick();
  uint32_t result = h.read(kRegResult), cause = h.read(kRegCause), status = h.read(kRegStatus);
  std::printf("before LOG_CLEAR: RESULT 0x%02x CAUSE 0x%06x STATUS 0x%08x; after it: RESULT "
              "0x%02x CAUSE 0x%06x STATUS 0x%08x\n",
              before.result, before.cause, before.status, result, cause, status);
  LogImage expected = log_clear(log_image(before.result, before.cause, before.status), 0, false);
  expect_log(h, "after LOG_CLEAR", result, cause, status, expected);
  expect_eq(h, "STATUS.START_BLOCKED", (status >> 17) & 1, 0);
  expect_error_pair(h, expected.error);
  expect_eq(h, "rh_req rises", h.rh_req_rise_count, rises);

  // The same run again, with the same prediction
  start(h);
  h.wait_run_end(200000);
  h.ticks(16);
  expect_prediction(h, read_log(h), p);
  expect_idle_outputs(h);
  if (!h.handoff_done) h.error("reset handoff of the second run did not complete");
  return h.errors();
}

// Interval 1's commit left out by the sequencer: from the last shift of
// interval 0 to three edges past the commit edge, the commit strobe is
// cleared and the word flop put back after every edge that sets them. With
// equal words interval 0's word serves interval 1 as well.
int run_missed_commit(const TestContext& t, bool equal_words) {
  std::mt19937_64 rng(t.seed);
  const int length = 16, patterns = 4, intervals = 3;
  RunSpec spec = basic_spec(length, intervals, patterns, t.seed);
  make_records(spec, rng);
  std::vector<uint16_t> words = changing_words(intervals, rng);
  if (equal_words) {
    words[1] = words[0];
    if (words[2] == words[1]) words[2] = uint16_t(~words[1]);
  }
  for (int i = 0; i < intervals; ++i) spec.records[size_t(i)].tp_word = words[size_t(i)];
  const RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  const int window = patterns;  // interval 1's first window
  const uint32_t expected_cause = missed_commit_cause(p, window);
  std::printf("words 0x%04x 0x%04x 0x%04x, model cause 0x%06x for a missed commit of window %d\n",
              words[0], words[1], words[2], expected_cause, window);
  if (equal_words != !expected_cause) {
    std::printf("ERROR test setup: the model's cause does not follow the words\n");
    return 1;
  }

  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  if (!h.signal_exists(kSeqTpFlop) || !h.signal_exists(kSeqTpCommitFlop)) {
    h.error(std::string("test setup: ") + kSeqTpFlop + " or " + kSeqTpCommitFlop +
            " not found in the design");
    return h.errors();
  }
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  if (!h.wait_for([&] { return h.shifts_this_run >= uint64_t(patterns * length); }, 20000,
                  "last shift of interval 0"))
    return h.errors();
  const uint64_t last_shift = h.last_shift_cycle;
  const uint64_t commit =
      last_shift + uint64_t(capture_distance(spec.records[0].cap, 0, kScanEnK)) - 1;
  expect_eq(h, "tp_en in interval 0", h.tp_en(), words[0]);

  // Suppression
  h.tp_monitor.tp_en_forced = true;
  h.mark_upset();
  uint64_t strobe_cleared = 0, word_restored = 0;
  uint32_t tp_after = ~0u;
  std::vector<uint32_t> value;
  while (h.cycle() < commit + 3) {
    // The port two cycles after the commit edge, before a cause 19 can
    // start the exit, whose first step clears it
    if (h.cycle() == commit + 2) tp_after = h.tp_en();
    h.tick();
    if (h.read_signal(kSeqTpCommitFlop, value) && value[0]) {
      if (!h.write_signal(kSeqTpCommitFlop, {0u})) h.error("could not clear the commit strobe");
      if (!strobe_cleared) strobe_cleared = h.cycle();
    }
    if (!equal_words && h.read_signal(kSeqTpFlop, value) && (value[0] & 0xFFFF) == words[1]) {
      if (!h.write_signal(kSeqTpFlop, {words[0]})) h.error("could not write the tp_en flop");
      if (!word_restored) word_restored = h.cycle();
    }
  }
  std::printf("last shift %llu, commit edge %llu, strobe cleared after edge %llu, word put back "
              "after edge %llu\n",
              (unsigned long long)last_shift, (unsigned long long)commit,
              (unsigned long long)strobe_cleared, (unsigned long long)word_restored);
  if (!strobe_cleared) h.error("test setup: the sequencer's commit strobe was never set");
  if (!equal_words && word_restored != commit)
    h.error("test setup: the sequencer's word did not arrive at the commit edge");
  h.ticks(2);
  expect_eq(h, "tp_en after the left-out commit", tp_after, words[0]);

  // RESULT from here to the end of the exit, and the first rise of rh_req
  uint32_t result = kResultRunning, wrong_result = 0;
  uint64_t wrong_setup = 0, deadline = h.cycle() + 400000;
  while (h.cycle() < deadline) {
    uint64_t setup = h.cycle();
    result = h.read(kRegResult);
    if (reads_pass_or_fail(result) && !wrong_setup) {
      wrong_result = result;
      wrong_setup = setup;
    }
    if (result_code(result) != kResultRunning && !h.rh_req() && !h.clamp_en() &&
        h.q_reqn() == (1u << kNumQPorts) - 1)
      break;
    h.ticks(8);
  }
  h.ticks(16);
  Log log = read_log(h);
  std::printf("RESULT 0x%02x CAUSE 0x%06x STATUS 0x%08x, rh_req rises %llu, first at %llu\n",
              log.result, log.cause, log.status, (unsigned long long)h.rh_req_rise_count,
              (unsigned long long)h.rh_req_rise_cycle);
  if (result_code(log.result) == kResultRunning) {
    h.error("the run did not end");
    return h.errors();
  }

  if (expected_cause) {
    if (wrong_setup)
      h.error("RESULT read " + hex(wrong_result) + " with setup after edge " +
              std::to_string(wrong_setup) + " after a left-out commit of a new word");
    expect_eq(h, "RESULT", log.result & (kResultCodeMask | kResultError),
              kResultBistFault | kResultError);
    expect_eq(h, "CAUSE bit 19", log.cause & kCauseTestPoint, expected_cause);
    expect_eq(h, "abort causes", log.cause & kAbortCauses, 0);
    expect_eq(h, "STATUS.ERROR", (log.status >> 16) & 1, 1);
    expect_eq(h, "rh_req rises", h.rh_req_rise_count, 1);
    // Without cause 19 the rise is the normal exit's, which is no measure of the bound
    if (h.rh_req_rise_count && (log.cause & kCauseTestPoint)) {
      metric("bist_fault_to_rh_req_cycles", (long long)(h.rh_req_rise_cycle - commit));
      if (h.rh_req_rise_cycle - commit > kHandoffBound)
        h.error("commit edge to rh_req over 256 cycles");
    }
    expect_error_pair(h, true);
  } else {
    expect_prediction(h, log, p);
    expect_eq(h, "CAUSE bit 19", log.cause & kCauseTestPoint, 0);
    expect_eq(h, "model result", p.result, kResultPass);
  }
  if (!h.handoff_done) h.error("reset handoff did not complete");
  expect_idle_outputs(h);
  return h.errors();
}

int test_gap_tp_commit_missed(const TestContext& t) { return run_missed_commit(t, false); }
int test_gap_tp_commit_missed_equal(const TestContext& t) { return run_missed_commit(t, true); }

const bool registered = register_tests({
    {"gap_log_clear_seq_idle", test_gap_log_clear_seq_idle},
    {"gap_log_clear_idle_report", test_gap_log_clear_idle_report},
    {"gap_log_clear_after_run", test_gap_log_clear_after_run},
    {"gap_tp_commit_missed", test_gap_tp_commit_missed},
    {"gap_tp_commit_missed_equal", test_gap_tp_commit_missed_equal},
});

}  // namespace

}  // namespace uvl
