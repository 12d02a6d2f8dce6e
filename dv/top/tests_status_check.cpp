// Run-status report check, tp_en change check, APB serving phase and STATUS after a sequencer fault
#include <cstdio>
#include <string>
#include <vector>

#include "seq_probe.h"
#include "tests.h"

namespace uvl {

namespace {

// Error pair from its first (1, 0) on: it must never read (0, 1) again
class ErrorPairWatch {
 public:
  explicit ErrorPairWatch(Harness& h) : h_(h) {
    h_.cycle_watch = [this] { step(); };
  }
  ~ErrorPairWatch() { h_.cycle_watch = nullptr; }

  void step() {
    bool error = h_.safe_err_p() && !h_.safe_err_n();
    if (error && !set_cycle) set_cycle = h_.cycle();
    if (set_cycle && !error && !dropped_cycle) dropped_cycle = h_.cycle();
  }

  void stop() { h_.cycle_watch = nullptr; }

  uint64_t set_cycle = 0;
  uint64_t dropped_cycle = 0;

 private:
  Harness& h_;
};

// Waits for the exit to end (RESULT has left running and the handoff is
// complete), or gives up after max_cycles
bool wait_exit_end(Harness& h, uint64_t max_cycles) {
  uint64_t deadline = h.cycle() + max_cycles;
  while (h.cycle() < deadline) {
    h.ticks(64);
    if (result_code(h.read(kRegResult)) != kResultRunning && !h.rh_req() && !h.clamp_en() &&
        h.q_reqn() == (1u << kNumQPorts) - 1)
      return true;
  }
  return false;
}

void expect_bist_fault_exit(Harness& h, uint32_t cause, uint64_t fault_cycle) {
  if (!h.wait_for([&] { return h.rh_req_rise_count > 0; }, 4096, "rh_req after the fault")) return;
  long long cycles = (long long)(h.rh_req_rise_cycle - fault_cycle);
  std::printf("fault at cycle %llu, rh_req at %llu\n", (unsigned long long)fault_cycle,
              (unsigned long long)h.rh_req_rise_cycle);
  metric("bist_fault_to_rh_req_cycles", cycles);
  if (cycles > (long long)kHandoffBound) h.error("BIST fault to rh_req over 256 cycles");
  if (!wait_exit_end(h, 200000)) h.error("the exit did not end");
  h.ticks(16);
  Log log = read_log(h);
  std::printf("RESULT 0x%02x CAUSE 0x%06x STATUS 0x%08x\n", log.result, log.cause, log.status);
  expect_eq(h, "RESULT", result_code(log.result), kResultBistFault);
  expect_eq(h, "RESULT.ERROR", (log.result >> 4) & 1, 1);
  expect_eq(h, "CAUSE bit", log.cause & cause, cause);
  expect_eq(h, "abort causes", log.cause & kAbortCauses, 0);
  expect_eq(h, "STATUS.ERROR", (log.status >> 16) & 1, 1);
  expect_eq(h, "rh_req rises", h.rh_req_rise_count, 1);
  if (!h.handoff_done) h.error("reset handoff did not complete");
  expect_idle_outputs(h);
  expect_error_pair(h, true);
}

// Run-status report stuck at 1 from power-on, with no run: a BIST fault with
// cause 20 and no handoff, START refused until rst_n, and a normal run after
// rst_n once the report is free again
int test_status_report_stuck_high(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(16, 2, 4, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  ReportForce report(h);
  if (!report.found()) return h.errors();
  load_image(h, spec);

  h.mark_upset();
  report.force(kReportRunBit, true);
  h.power_on_reset();
  ErrorPairWatch watch(h);
  h.ticks(64);
  Log log = read_log(h);
  std::printf("report held at 1: RESULT 0x%02x CAUSE 0x%06x STATUS 0x%08x\n", log.result,
              log.cause, log.status);
  expect_eq(h, "RESULT", result_code(log.result), kResultBistFault);
  expect_eq(h, "RESULT.ERROR", (log.result >> 4) & 1, 1);
  expect_eq(h, "CAUSE bit 20", log.cause & kCauseRunStatus, kCauseRunStatus);
  expect_eq(h, "STATUS.ERROR", (log.status >> 16) & 1, 1);
  expect_eq(h, "STATUS.START_BLOCKED", (log.status >> 17) & 1, 1);
  expect_error_pair(h, true);
  if (!h.apb(true, kRegCtrl, kCtrlStart).slverr) h.error("START accepted with the report held");

  // A held cause is logged again by LOG_CLEAR, if the clear is accepted at all
  h.apb(true, kRegCtrl, kCtrlLogClear);
  h.ticks(2000);
  log = read_log(h);
  std::printf("after LOG_CLEAR and 2000 cycles: RESULT 0x%02x CAUSE 0x%06x\n", log.result,
              log.cause);
  expect_eq(h, "CAUSE bit 20 after LOG_CLEAR", log.cause & kCauseRunStatus, kCauseRunStatus);
  expect_eq(h, "STATUS.ERROR after LOG_CLEAR", (log.status >> 16) & 1, 1);
  expect_error_pair(h, true);
  if (!h.apb(true, kRegCtrl, kCtrlStart).slverr) h.error("START accepted after LOG_CLEAR");
  expect_eq(h, "q_reqn falls", h.quiesce_count, 0);
  expect_eq(h, "clamp_en rises", h.clamp_rise_count, 0);
  expect_eq(h, "rh_req rises", h.rh_req_rise_count, 0);
  watch.stop();
  if (!watch.set_cycle) h.error("error pair never set");
  if (watch.dropped_cycle)
    h.error("error pair back at (0, 1) at cycle " + std::to_string(watch.dropped_cycle) +
            " with the report still held");

  // rst_n with the report free, then a fault-free run
  report.release();
  h.ticks(4);
  h.set_rst_n(false);
  h.ticks(4);
  h.set_rst_n(true);
  h.ticks(4);
  h.clear_upset();
  log = read_log(h);
  expect_eq(h, "RESULT after rst_n", log.result, 0);
  expect_eq(h, "CAUSE after rst_n", log.cause, 0);
  expect_error_pair(h, false);
  std::printf("--- the run after rst_n\n");
  RunPrediction p = run_and_check(h, spec, false);
  expect_eq(h, "model result", p.result, kResultPass);
  return h.errors();
}

// Run-status report stuck at 0 in the second window of a run: cause 20 and
// the exit within 256 cycles
int test_status_report_stuck_low(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int length = 16, patterns = 4;
  RunSpec spec = basic_spec(length, 2, patterns, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  ReportForce report(h);
  if (!report.found()) return h.errors();
  begin(h, spec);
  if (!h.wait_for([&] { return h.shifts_this_run >= uint64_t(length + length / 2); }, 20000,
                  "second window"))
    return h.errors();
  expect_eq(h, "run report in the run", report.value(kReportRunBit), 1);
  h.mark_upset();
  report.force(kReportRunBit, false);
  expect_bist_fault_exit(h, kCauseRunStatus, h.cycle());
  report.release();
  h.ticks(64);
  expect_eq(h, "RESULT after the release", result_code(h.read(kRegResult)), kResultBistFault);
  return h.errors();
}

// The commit edge of interval i's first window, one edge before its first
// shift, from the last shift edge of the window before (at cycle last_shift)
uint64_t commit_edge(const RunSpec& spec, int interval, uint64_t last_shift) {
  return last_shift + uint64_t(capture_distance(spec.records[size_t(interval - 1)].cap, 0,
                                                kScanEnK)) -
         1;
}

uint64_t change_cycle(Harness& h, uint16_t word) {
  for (const TpChange& change : h.tp_monitor.changes)
    if (change.word == word) return change.cycle;
  return 0;
}

enum class TpTiming { kEarlyInCapture, kEarlyOneEdge, kLateOneEdge };

// The right word on tp_en at the wrong edge of the boundary into interval 2.
// The boundary into interval 1 is left alone and shows where the commit
// edge falls. With with_commit the sequencer's commit strobe moves with the
// word, as a fault in its commit timing would move both, so the guard's
// copy of the word agrees with tp_en and only the check of the change edge
// can see the fault.
int run_tp_change(const TestContext& t, TpTiming timing, bool with_commit = false) {
  std::mt19937_64 rng(t.seed);
  const int length = 16, patterns = 4;
  RunSpec spec = basic_spec(length, 3, patterns, t.seed);
  make_records(spec, rng);
  std::vector<uint16_t> words = changing_words(3, rng);
  for (size_t i = 0; i < words.size(); ++i) spec.records[i].tp_word = words[i];
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  if (!h.signal_exists(kSeqTpFlop) || !h.signal_exists(kSeqTpCommitFlop)) {
    h.error(std::string(kSeqTpFlop) + " or its commit strobe not found in the design");
    return h.errors();
  }
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  h.tp_monitor.changes.clear();
  start(h);

  // Boundary into interval 1: the word must change exactly at the commit edge
  auto last_shift_of = [&](int interval) {
    uint64_t shifts = uint64_t(interval * patterns * length);
    h.wait_for([&] { return h.shifts_this_run >= shifts; }, 20000, "last shift of an interval");
    return h.last_shift_cycle;
  };
  uint64_t commit_1 = commit_edge(spec, 1, last_shift_of(1));
  h.ticks(int(commit_1 - h.cycle()) + 2);
  std::printf("words 0x%04x 0x%04x 0x%04x, interval 1 committed at %llu, expected %llu\n",
              words[0], words[1], words[2], (unsigned long long)change_cycle(h, words[1]),
              (unsigned long long)commit_1);
  if (change_cycle(h, words[1]) != commit_1) {
    h.error("test setup: interval 1's word not at the predicted commit edge");
    return h.errors();
  }

  // Boundary into interval 2
  uint64_t last_shift = last_shift_of(2);
  uint64_t commit = commit_edge(spec, 2, last_shift);
  auto pulses = capture_schedule(spec.records[1].cap, kScanEnK);
  uint64_t last_pulse = last_shift + uint64_t(pulses.back().offset);
  uint64_t fault_edge = timing == TpTiming::kEarlyInCapture ? last_pulse - 1
                        : timing == TpTiming::kEarlyOneEdge ? commit - 1
                                                            : commit + 1;
  std::printf("last shift %llu, last capture pulse %llu, commit edge %llu, word at %llu\n",
              (unsigned long long)last_shift, (unsigned long long)last_pulse,
              (unsigned long long)commit, (unsigned long long)fault_edge);
  auto set_word = [&](uint16_t word) {
    if (!h.write_signal(kSeqTpFlop, {word})) h.error("could not write the tp_en flop");
  };
  auto set_commit = [&](bool commit_now) {
    if (with_commit && !h.write_signal(kSeqTpCommitFlop, {uint32_t(commit_now)}))
      h.error("could not write the commit strobe");
  };
  if (timing == TpTiming::kLateOneEdge) {
    h.ticks(int(commit - h.cycle()));
    expect_eq(h, "tp_en at the commit edge", h.tp_en(), words[2]);
    h.tp_monitor.tp_en_forced = true;
    h.mark_upset();
    set_word(words[1]);
    set_commit(false);
    h.tick();
    set_word(words[2]);
    set_commit(true);
  } else {
    // The word is written after the edge before which it takes effect, and
    // again after every edge up to the commit edge
    h.ticks(int(fault_edge - h.cycle()));
    expect_eq(h, "tp_en before the early word", h.tp_en(), words[1]);
    h.tp_monitor.tp_en_forced = true;
    h.mark_upset();
    set_word(words[2]);
    set_commit(true);
    while (h.cycle() < commit) {
      h.tick();
      set_word(words[2]);
    }
  }
  expect_bist_fault_exit(h, kCauseTestPoint, fault_edge);
  return h.errors();
}

int test_tp_change_early_capture(const TestContext& t) {
  return run_tp_change(t, TpTiming::kEarlyInCapture);
}
int test_tp_change_early(const TestContext& t) { return run_tp_change(t, TpTiming::kEarlyOneEdge); }
int test_tp_change_late(const TestContext& t) { return run_tp_change(t, TpTiming::kLateOneEdge); }
int test_tp_commit_early_capture(const TestContext& t) {
  return run_tp_change(t, TpTiming::kEarlyInCapture, true);
}
int test_tp_commit_early(const TestContext& t) {
  return run_tp_change(t, TpTiming::kEarlyOneEdge, true);
}
int test_tp_commit_late(const TestContext& t) {
  return run_tp_change(t, TpTiming::kLateOneEdge, true);
}

// A fault-free run whose words change between intervals, with a retry and
// a diagnostic re-run of every failing interval: cause 19 never appears,
// and every word arrives one edge before a window's first shift
int test_tp_change_clean(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int intervals = 3, patterns = 4, length = 16;
  RunSpec spec = basic_spec(length, intervals, patterns, t.seed);
  spec.cfg.diag_en = true;
  spec.cfg.retry_limit = 1;
  make_records(spec, rng);
  good_diag_table(spec.cfg, spec.records, spec.part);
  place_tables(spec.records);
  RunPrediction p;
  for (int attempt = 0; attempt < 400; ++attempt) {
    Fault fault{Fault::Kind(rng() % 2), int(rng() % kNumChains), int(rng() % length), 0, 1 << 30};
    if (bit_of(spec.records[0].mask, fault.chain)) continue;
    spec.faults = {fault};
    p = predict(spec.cfg, spec.records, faulty(spec));
    if (p.result == kResultFail && !p.x_reached_diag && (p.diag_run & 1)) break;
  }
  if (p.result != kResultFail || !(p.diag_run & 1) || p.retries[0] != 1) {
    std::printf("ERROR test setup: no fault gives a retry and a re-run of interval 0\n");
    return 1;
  }
  std::vector<uint16_t> words = changing_words(intervals, rng);
  for (int i = 0; i < intervals; ++i) spec.records[size_t(i)].tp_word = words[size_t(i)];
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  h.record_shift_windows = true;
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  h.tp_monitor.changes.clear();
  start(h);
  uint64_t deadline = h.cycle() + 400000;
  while (result_code(h.read(kRegResult)) == kResultRunning && h.cycle() < deadline) {
    if (h.read(kRegCause) & kCauseTestPoint) {
      h.error("cause 19 logged at cycle " + std::to_string(h.cycle()));
      break;
    }
    h.ticks(30);
  }
  h.wait_run_end(400000);
  h.ticks(16);
  Log log = read_log(h);
  std::printf("RESULT 0x%02x CAUSE 0x%06x, retries 0x%x, DIAG_RUN 0x%x\n", log.result, log.cause,
              log.retries, p.diag_run);
  expect_prediction(h, log, p);
  expect_eq(h, "CAUSE bit 19", log.cause & kCauseTestPoint, 0);
  expect_diag_log(h, p);

  // Word order: interval i, then for each retry or re-run of i the next
  // interval's word from the boundary window and i's word again. A commit of
  // the word already on tp_en is no change.
  std::vector<uint16_t> expected;
  auto expect_word = [&](uint16_t word) {
    if (expected.empty() || expected.back() != word) expected.push_back(word);
  };
  for (int i = 0; i < intervals; ++i) {
    expect_word(words[size_t(i)]);
    int replays = p.retries[size_t(i)] + int(p.diag_run >> i & 1);
    for (int n = 0; n < replays; ++n) {
      if (i + 1 < intervals) expect_word(words[size_t(i + 1)]);
      expect_word(words[size_t(i)]);
    }
  }
  expect_word(0);
  std::vector<uint16_t> seen;
  std::string text;
  for (const TpChange& change : h.tp_monitor.changes) {
    seen.push_back(change.word);
    text += " " + hex(change.word) + "@" + std::to_string(change.cycle);
  }
  std::printf("tp_en changes:%s\n", text.c_str());
  if (seen != expected) h.error("tp_en words differ from the retry and re-run order");

  // Every word but the exit's clear lands one edge before a window's first shift
  for (const TpChange& change : h.tp_monitor.changes) {
    if (!change.word) continue;
    bool placed = false;
    for (const ShiftWindow& window : h.shift_windows)
      placed = placed || window.first_shift_cycle == change.cycle + 1;
    if (!placed)
      h.error("tp_en took " + hex(change.word) + " at cycle " + std::to_string(change.cycle) +
              ", not one edge before a window's first shift");
  }
  return h.errors();
}

// One APB read whose setup phase is the cycle after the current edge, with
// the value that the harness saw on a port in that cycle
struct ServedRead {
  uint64_t setup_edge;
  uint32_t port_in_setup;
  uint32_t port_in_access;
  ApbResult answer;
};

ServedRead read_tp_applied(Harness& h) {
  ServedRead read{h.cycle(), h.tp_en(), 0, {}};
  h.start_apb(false, kRegTpApplied, 0);
  h.tick();
  read.port_in_access = h.tp_en();
  while (!h.apb_done()) h.tick();
  read.answer = h.apb_last();
  return read;
}

// Transfers served in their setup phase: STATUS and RESULT read right after
// START see the run, and TP_APPLIED read around a commit edge returns the
// word of its setup cycle, presented in the access phase
int test_apb_serving_phase(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int length = 16, patterns = 4;
  RunSpec spec = basic_spec(length, 3, patterns, t.seed);
  make_records(spec, rng);
  std::vector<uint16_t> words = changing_words(3, rng);
  for (size_t i = 0; i < words.size(); ++i) spec.records[i].tp_word = words[i];
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);

  // A configuration write, then its read in the next setup phase
  uint32_t mode = mode_register(spec.cfg);
  if (!h.write(kRegMode, mode | 4)) h.error("MODE write refused");
  expect_eq(h, "MODE read after its write", h.read(kRegMode), mode | 4);
  if (!h.write(kRegMode, mode)) h.error("MODE write refused");
  if (!h.write(kRegTpEnable, 0x1234)) h.error("TP_ENABLE write refused");
  expect_eq(h, "TP_ENABLE read after its write", h.read(kRegTpEnable), 0x1234);

  // START, then STATUS and RESULT back to back
  expect_eq(h, "STATUS.RUN_ACTIVE before START", h.read(kRegStatus) & kStatusRunActive, 0);
  h.begin_run();
  h.tp_monitor.changes.clear();
  uint64_t start_setup = h.cycle();
  if (h.apb(true, kRegCtrl, kCtrlStart).slverr) h.error("START refused");
  uint64_t status_setup = h.cycle();
  ApbResult status = h.apb(false, kRegStatus, 0);
  ApbResult result = h.apb(false, kRegResult, 0);
  std::printf("START setup after edge %llu, STATUS setup after edge %llu reads 0x%08x, RESULT "
              "0x%02x\n",
              (unsigned long long)start_setup, (unsigned long long)status_setup, status.rdata,
              result.rdata);
  expect_eq(h, "STATUS read two edges after START's setup phase", status_setup, start_setup + 2);
  expect_eq(h, "STATUS.RUN_ACTIVE right after START", status.rdata & kStatusRunActive,
            kStatusRunActive);
  expect_eq(h, "STATUS.ISOLATED right after START", status.rdata & kStatusIsolated,
            kStatusIsolated);
  expect_eq(h, "RESULT right after START", result_code(result.rdata), kResultRunning);

  // TP_APPLIED around the commit edges into intervals 1 and 2. Shift edges
  // fall on B edges, so back-to-back reads have one parity against every
  // commit edge, and the two boundaries use both.
  std::vector<ServedRead> reads;
  for (int interval = 1; interval < 3; ++interval) {
    uint64_t shifts = uint64_t(interval * patterns * length);
    if (!h.wait_for([&] { return h.shifts_this_run >= shifts; }, 20000, "interval boundary"))
      return h.errors();
    uint64_t commit = commit_edge(spec, interval, h.last_shift_cycle);
    uint64_t first_setup = interval == 1 ? commit - 3 : commit - 2;
    h.ticks(int(first_setup - h.cycle()));
    for (int n = 0; n < 3; ++n) reads.push_back(read_tp_applied(h));
    if (change_cycle(h, words[size_t(interval)]) != commit)
      h.error("test setup: interval " + std::to_string(interval) +
              "'s word not at the predicted commit edge " + std::to_string(commit));
  }
  bool straddled = false;
  for (const ServedRead& read : reads) {
    std::printf("TP_APPLIED setup after edge %llu: tp_en 0x%04x in setup, 0x%04x in access, "
                "read 0x%04x\n",
                (unsigned long long)read.setup_edge, read.port_in_setup, read.port_in_access,
                read.answer.rdata);
    straddled = straddled || read.port_in_setup != read.port_in_access;
    if (read.answer.slverr) h.error("TP_APPLIED read refused");
    expect_eq(h, "TP_APPLIED against tp_en in its setup cycle", read.answer.rdata,
              read.port_in_setup);
  }
  if (!straddled) h.error("test setup: no read had a commit edge between its two phases");

  h.wait_run_end(200000);
  h.ticks(16);
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  expect_prediction(h, read_log(h), p);
  expect_eq(h, "model result", p.result, kResultPass);
  return h.errors();
}

// STATUS and RESULT from a sequencer fault (its state register stuck at
// idle in mid-run) to the safe state and beyond. STATUS.RUN_ACTIVE reads 1
// in every read. Reads alternate between STATUS and RESULT from offset
// cycles after the upset, so four runs read each at every edge.
struct FaultWindowRead {
  uint64_t setup_edge;
  uint32_t addr;
  uint32_t rdata;
};

int run_seq_fault_window(const TestContext& t, int offset, bool& saw_first) {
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
  uint32_t before = h.read(kRegStatus);
  expect_eq(h, "STATUS flags before the upset",
            before & (kStatusRunActive | kStatusIsolated | kStatusError),
            kStatusRunActive | kStatusIsolated);

  // The state register stuck at idle in mid-run. A flipped state bit is
  // found and exited within a few cycles, too soon for the safe state.
  h.mark_upset();
  for (int bit = 0; bit < 10; ++bit)
    if (!h.hold_bit(kSeqState, bit, bit == 0)) h.error("could not hold the sequencer's state");
  const uint64_t upset = h.cycle();

  // Detection is taken as the first edge after which the guard's exit order
  // or the error pair is set. The fault may be found earlier inside the
  // guard, which the ports cannot show.
  uint64_t detection = 0;
  ErrorPairWatch pair(h);
  h.cycle_watch = [&] {
    pair.step();
    if (!detection && (bit_of_signal(h, kGuardExitOrder, 0) || pair.set_cycle))
      detection = h.cycle();
  };
  h.ticks(offset);
  std::vector<FaultWindowRead> reads;
  while (!h.rh_req_rise_count || h.cycle() < h.rh_req_rise_cycle + 2048) {
    if (h.cycle() > upset + 8192) {
      h.error("no rh_req within 8192 cycles of the upset");
      return h.errors();
    }
    uint32_t addr = reads.size() % 2 ? kRegResult : kRegStatus;
    uint64_t setup = h.cycle();
    ApbResult answer = h.apb(false, addr, 0);
    reads.push_back(FaultWindowRead{setup, addr, answer.rdata});
  }
  h.cycle_watch = nullptr;
  const uint64_t rise = h.rh_req_rise_cycle, decision = rise - 1;
  std::printf("upset after edge %llu, detection at %llu, error pair at %llu, decision at %llu, "
              "rh_req at %llu\n",
              (unsigned long long)upset, (unsigned long long)detection,
              (unsigned long long)pair.set_cycle, (unsigned long long)decision,
              (unsigned long long)rise);
  if (!detection) {
    h.error("the fault was never detected");
    return h.errors();
  }
  if (rise - detection > kHandoffBound) h.error("detection to rh_req over 256 cycles");

  // The safe state: rh_req still high long after rh_ack
  if (!h.rh_req() || !h.resetctl.ack || !h.clamp_en())
    h.error("test setup: the upset did not end in the safe state (rh_req " +
            std::to_string(h.rh_req()) + ", rh_ack " + std::to_string(h.resetctl.ack) +
            ", clamp_en " + std::to_string(h.clamp_en()) + ", rh_req rises " +
            std::to_string(h.rh_req_rise_count) + ")");

  // Between detection and decision, then from the decision on
  int wrong = 0;
  auto check = [&](const FaultWindowRead& read, uint32_t mask, uint32_t expected,
                   const char* when) {
    if ((read.rdata & mask) == expected) return;
    if (!wrong++)
      h.error(std::string(read.addr == kRegStatus ? "STATUS " : "RESULT ") + hex(read.rdata) +
              " read with setup after edge " + std::to_string(read.setup_edge) + " " + when +
              ", expected " + hex(expected) + " in " + hex(mask));
  };
  // The run lock holds from START to rst_n whatever the sequencer reports,
  // through the run's end in the guard's view and the self-check's count
  const RegisterModel regs = configured_model(spec);
  const uint32_t lock = regs.status_flags() & kStatusRunActive;
  uint32_t last = ~0u;
  for (const FaultWindowRead& read : reads) {
    if (read.addr == kRegStatus && read.rdata != last) {
      std::printf("STATUS 0x%08x from the read with setup after edge %llu\n", read.rdata,
                  (unsigned long long)read.setup_edge);
      last = read.rdata;
    }
    if (read.setup_edge == detection + 1 && read.addr == kRegStatus) saw_first = true;
    if (read.addr == kRegStatus) check(read, kStatusRunActive, lock, "from the upset on");
    if (read.setup_edge <= detection) continue;
    if (read.setup_edge < decision) {
      // ISOLATED follows the sequencer's report here
      if (read.addr == kRegStatus) {
        check(read, kStatusError, kStatusError, "between detection and decision");
      } else if (result_code(read.rdata) != kResultBistFault) {
        check(read, kResultCodeMask, kResultRunning, "between detection and decision");
      }
    } else if (read.addr == kRegStatus) {
      check(read, kStatusRunActive | kStatusIsolated | kStatusError,
            kStatusRunActive | kStatusIsolated | kStatusError, "from the decision on");
    } else if (read.setup_edge >= decision + 2) {
      check(read, kResultCodeMask | kResultError, kResultBistFault | kResultError,
            "in the safe state");
    }
  }
  if (wrong) h.error(std::to_string(wrong) + " reads wrong");

  Log log = read_log(h);
  std::printf("RESULT 0x%02x CAUSE 0x%06x STATUS 0x%08x\n", log.result, log.cause, log.status);
  expect_eq(h, "CAUSE bit 14", log.cause & kCauseCountMismatch, kCauseCountMismatch);
  expect_eq(h, "abort causes", log.cause & kAbortCauses, 0);
  expect_error_pair(h, true);
  if (!pair.set_cycle || pair.set_cycle > rise) h.error("error pair not set by the rise of rh_req");
  if (pair.dropped_cycle) h.error("error pair back at (0, 1) after it was set");
  h.release_bits();
  return h.errors();
}

int test_status_seq_fault_window(const TestContext& t) {
  int errors = 0;
  bool saw_first = false;
  for (int offset = 0; offset < 4; ++offset) {
    std::printf("--- reads from %d cycles after the upset\n", offset);
    errors += run_seq_fault_window(t, offset, saw_first);
  }
  if (!saw_first) {
    std::printf("ERROR: test setup: no STATUS read in the cycle after the detection\n");
    ++errors;
  }
  return errors;
}

const bool registered = register_tests({
    {"status_report_stuck_high", test_status_report_stuck_high},
    {"status_report_stuck_low", test_status_report_stuck_low},
    {"tp_change_early_capture", test_tp_change_early_capture},
    {"tp_change_early", test_tp_change_early},
    {"tp_commit_early_capture", test_tp_commit_early_capture},
    {"tp_commit_early", test_tp_commit_early},
    {"tp_commit_late", test_tp_commit_late},
    {"tp_change_late", test_tp_change_late},
    {"tp_change_clean", test_tp_change_clean},
    {"apb_serving_phase", test_apb_serving_phase},
    {"status_seq_fault_window", test_status_seq_fault_window},
});

}  // namespace

}  // namespace uvl
