// Test-point enables through stops, faults, resets and forced bits
#include <cstdio>
#include <string>
#include <vector>

#include "Vuvl_top.h"
#include "tap.h"
#include "tests.h"

namespace uvl {

namespace {

constexpr uint32_t kTpEnableAddr = 0x030;
constexpr uint32_t kTpAppliedAddr = 0x074;
constexpr uint16_t kAllGroups = 0xFFFF;
const char kSeqTpFlop[] = "top.uvl_top.u_seq.tp_en_q";
const char kSeqState[] = "top.uvl_top.u_seq.state_q";

// Nonzero words, each different from the one before
std::vector<uint16_t> random_words(int count, std::mt19937_64& rng) {
  std::vector<uint16_t> words;
  while (int(words.size()) < count) {
    uint16_t word = uint16_t(rng());
    if (!word || word == kAllGroups || (!words.empty() && word == words.back())) continue;
    words.push_back(word);
  }
  return words;
}

void set_words(RunSpec& spec, const std::vector<uint16_t>& words) {
  for (size_t i = 0; i < words.size(); ++i) spec.records[i].tp_word = words[i];
}

void begin_with_words(Harness& h, RunSpec& spec, const std::vector<uint16_t>& words) {
  set_words(spec, words);
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  h.tp_monitor.changes.clear();
  start(h);
}

uint16_t tp_en(Harness& h) { return h.pins().tp_en; }
bool tp_mode(Harness& h) { return h.pins().tp_mode; }

std::string word_list(const std::vector<uint16_t>& words) {
  std::string text = "[";
  for (size_t n = 0; n < words.size(); ++n) {
    char word[8];
    std::snprintf(word, sizeof word, "%s%04x", n ? " " : "", unsigned(words[n]));
    text += word;
  }
  return text + "]";
}

std::vector<uint16_t> seen_words(Harness& h) {
  std::vector<uint16_t> words;
  for (const TpChange& change : h.tp_monitor.changes) words.push_back(change.word);
  return words;
}

// Words that tp_en took in the run, repeats merged, ending with the exit's 0
void expect_words(Harness& h, const std::vector<uint16_t>& expected) {
  std::vector<uint16_t> merged;
  for (uint16_t word : expected)
    if (merged.empty() || merged.back() != word) merged.push_back(word);
  if (merged.empty() || merged.back()) merged.push_back(0);
  std::vector<uint16_t> seen = seen_words(h);
  std::printf("tp_en words %s\n", word_list(seen).c_str());
  if (seen != merged) h.error("tp_en words " + word_list(seen) + ", expected " + word_list(merged));
}

// Interval i's word at its first window, and each replay of i (retry or
// re-run) after the boundary window that loaded the next interval's
std::vector<uint16_t> word_order(const std::vector<uint16_t>& words,
                                 const std::vector<int>& replays) {
  std::vector<uint16_t> order;
  for (size_t i = 0; i < words.size(); ++i) {
    order.push_back(words[i]);
    for (int n = 0; n < replays[i]; ++n) {
      if (i + 1 < words.size()) order.push_back(words[i + 1]);
      order.push_back(words[i]);
    }
  }
  return order;
}

void expect_applied(Harness& h, const char* where) {
  for (int attempt = 0; attempt < 4; ++attempt) {
    size_t changes = h.tp_monitor.changes.size();
    uint16_t word = tp_en(h);
    uint32_t applied = h.read(kTpAppliedAddr);
    if (h.tp_monitor.changes.size() != changes) continue;
    expect_eq(h, where, applied, word);
    return;
  }
  h.error(std::string(where) + ": tp_en kept changing during the read");
}

void expect_quiet_enables(Harness& h, const char* where) {
  expect_eq(h, (std::string("tp_en ") + where).c_str(), tp_en(h), 0);
  expect_eq(h, (std::string("tp_mode ") + where).c_str(), tp_mode(h), 0);
}

// The cycle after which the train of the last capture window stopped
uint64_t last_capture_pulse(Harness& h) {
  if (h.windows.empty() || h.windows.back().pulses.empty()) return 0;
  return h.windows.back().last_shift_cycle + uint64_t(h.windows.back().pulses.back().offset);
}

uint64_t last_clear_cycle(Harness& h) {
  for (auto change = h.tp_monitor.changes.rbegin(); change != h.tp_monitor.changes.rend(); ++change)
    if (!change->word) return change->cycle;
  return 0;
}

RunSpec launch_capture_spec(int length, int intervals, int patterns, std::mt19937_64& rng,
                            uint64_t seed) {
  RunSpec spec = basic_spec(length, intervals, patterns, seed);
  spec.records.resize(size_t(intervals));
  for (int i = 0; i < intervals; ++i) {
    spec.records[size_t(i)].index = i;
    spec.records[size_t(i)].seed = rng() | 1;
    // Launch on B at 4, capture on B at 10, A at 10 to 13
    spec.records[size_t(i)].cap = CaptureCfg{4, 4, true, 6};
  }
  make_records(spec, rng, false);
  return spec;
}

// ABORT between the launch and the capture pulse: the word stays until the
// train has stopped, then clears before rh_req
int test_tp_abort_launch_capture(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = launch_capture_spec(20, 2, 6, rng, t.seed);
  std::vector<uint16_t> words = random_words(2, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  begin_with_words(h, spec, words);
  if (!h.wait_for([&] { return h.windows.size() >= 3 && h.capture_open; }, 20000, "launch pulse"))
    return h.errors();
  size_t pulses_before = h.windows.back().pulses.size();
  expect_eq(h, "tp_en at the launch pulse", tp_en(h), words[0]);
  expect_eq(h, "tp_mode at the launch pulse", tp_mode(h), 1);
  if (h.apb(true, kRegCtrl, kCtrlAbort).slverr) h.error("ABORT refused");
  uint64_t abort_cycle = h.cycle();
  if (pulses_before != 1 || h.windows.back().pulses.size() > 2)
    h.error("test setup: the ABORT did not land between the launch and capture pulses");
  if (!h.wait_for([&] { return h.rh_req(); }, 1000, "rh_req after the ABORT")) return h.errors();
  std::printf("ABORT at cycle %llu, train stopped at %llu, tp_en cleared at %llu, rh_req at %llu\n",
              (unsigned long long)abort_cycle, (unsigned long long)last_capture_pulse(h),
              (unsigned long long)last_clear_cycle(h), (unsigned long long)h.rh_req_rise_cycle);
  // The train has stopped by the edge after its last pulse, and the clear
  // comes in the cycle after that stop, so either of the next two edges
  uint64_t clear = last_clear_cycle(h), stop_edge = last_capture_pulse(h);
  if (clear <= stop_edge || clear > stop_edge + 2)
    h.error("tp_en cleared " + std::to_string(int64_t(clear - stop_edge)) +
            " edges after the train's last pulse, not 1 or 2");
  StopExpect stop;
  stop.cause = kCauseAbort;
  expect_stopped_run(h, stop);
  expect_words(h, {words[0]});
  expect_quiet_enables(h, "after the run");
  expect_applied(h, "TP_APPLIED after the run");
  return h.errors();
}

// An uncorrectable word 11 in the prefetch of record 2 ends the run as a
// BIST fault while an earlier interval's word is applied
int test_tp_otp_double_bit(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(16, 3, 3, t.seed);
  make_records(spec, rng);
  std::vector<uint16_t> words = random_words(3, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  set_words(spec, words);
  load_image(h, spec);
  const uint32_t bad_word = kRecordBase + 2 * kRecordStride + kRecordWordTp;
  h.otp.data_flip[bad_word] = 0x0000010000000008ull;
  h.power_on_reset();
  configure(h, spec);
  h.tp_monitor.changes.clear();
  start(h);
  if (!h.wait_for([&] { return h.rh_req(); }, 40000, "rh_req after the bad word"))
    return h.errors();
  long long cycles = (long long)(h.rh_req_rise_cycle - h.otp.bad_response_cycle);
  std::printf("bad word answered at cycle %llu, rh_req %lld cycles later\n",
              (unsigned long long)h.otp.bad_response_cycle, cycles);
  if (!h.otp.bad_response_cycle) h.error("the bad word was never read");
  if (cycles > 256) h.error("BIST fault to rh_req over 256 cycles");
  bool applied = false;
  for (const TpChange& change : h.tp_monitor.changes)
    applied = applied || (change.word && change.cycle < h.otp.bad_response_cycle);
  if (!applied) h.error("test setup: no word was applied when the bad word came");
  StopExpect stop{kResultBistFault, kCauseOtpUncorrectable};
  expect_stopped_run(h, stop);
  std::vector<uint16_t> seen = seen_words(h);
  if (seen.size() < 2 || seen.back() || seen[0] != words[0] ||
      (seen.size() == 3 && seen[1] != words[1]) || seen.size() > 3)
    h.error("tp_en words " + word_list(seen) + ", expected " + word_list({words[0], 0}) + " or " +
            word_list({words[0], words[1], 0}));
  expect_quiet_enables(h, "after the run");
  return h.errors();
}

// A droop pause over the reseed into interval 1: the new word comes with
// the first shift after the resume, and the data are unchanged
int test_tp_droop_reseed(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int patterns = 3, length = 16;
  RunSpec spec = basic_spec(length, 2, patterns, t.seed);
  make_records(spec, rng);
  std::vector<uint16_t> words = random_words(2, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  h.record_shift_windows = true;
  begin_with_words(h, spec, words);
  if (!h.wait_for([&] { return h.shifts_this_run == uint64_t(patterns * length); }, 20000,
                  "last shift of interval 0"))
    return h.errors();
  h.droop_warn = true;
  h.ticks(40);
  h.droop_warn = false;
  uint64_t release_cycle = h.cycle();
  expect_eq(h, "tp_en through the pause", tp_en(h), words[0]);
  h.wait_run_end(100000);
  h.ticks(16);
  Log log = read_log(h);
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  expect_prediction(h, log, p);
  expect_eq(h, "model result", p.result, kResultPass);
  expect_words(h, words);
  if (h.tp_monitor.changes.size() >= 2 && h.shift_windows.size() > size_t(patterns)) {
    uint64_t change = h.tp_monitor.changes[1].cycle;
    uint64_t first_shift = h.shift_windows[size_t(patterns)].first_shift_cycle;
    std::printf("droop released at %llu, interval 1 first shift at %llu, word changed at %llu\n",
                (unsigned long long)release_cycle, (unsigned long long)first_shift,
                (unsigned long long)change);
    expect_eq(h, "cycle of interval 1's word, one edge before its first shift", change,
              first_shift - 1);
    if (change < release_cycle) h.error("interval 1's word applied during the droop pause");
  }
  expect_quiet_enables(h, "after the run");
  return h.errors();
}

// A mismatch that passes on retry: the retry applies interval 1's word again
int test_tp_retry(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int patterns = 4;
  RunSpec spec = basic_spec(16, 3, patterns, t.seed);
  spec.cfg.retry_limit = 2;
  make_records(spec, rng);
  pick_intermittent_fault(spec, rng, 1, patterns, 2 * patterns - 1);
  std::vector<uint16_t> words = random_words(3, rng);
  set_words(spec, words);
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  begin_with_words(h, spec, words);
  h.wait_run_end(200000);
  h.ticks(16);
  expect_prediction(h, read_log(h), p);
  expect_eq(h, "model result", p.result, kResultIntermittent);
  expect_words(h, word_order(words, p.retries));
  expect_quiet_enables(h, "after the run");
  return h.errors();
}

// A diagnostic re-run of each failing interval applies its word again
int test_tp_diag_rerun(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int intervals = 2;
  RunSpec spec = basic_spec(16, intervals, 4, t.seed);
  spec.cfg.diag_en = true;
  spec.records.resize(size_t(intervals));
  for (int i = 0; i < intervals; ++i) {
    spec.records[size_t(i)].index = i;
    spec.records[size_t(i)].seed = rng() | 1;
    spec.records[size_t(i)].cap = CaptureCfg{1, 1, true, 0};
  }
  make_records(spec, rng, false);
  good_diag_table(spec.cfg, spec.records, spec.part);
  place_tables(spec.records);
  RunPrediction p;
  for (int attempt = 0; attempt < 400; ++attempt) {
    Fault fault{Fault::Kind(rng() % 2), int(rng() % kNumChains), int(rng() % 16), 0, 1 << 30};
    if (bit_of(spec.records[0].mask, fault.chain) || bit_of(spec.records[1].mask, fault.chain))
      continue;
    spec.faults = {fault};
    p = predict(spec.cfg, spec.records, faulty(spec));
    if (p.result == kResultFail && !p.x_reached_diag && (p.diag_run & 1)) break;
  }
  if (p.result != kResultFail || !(p.diag_run & 1)) {
    std::printf("ERROR test setup: no fault gives a re-run of interval 0\n");
    return 1;
  }
  std::vector<uint16_t> words = random_words(intervals, rng);
  std::vector<int> replays(size_t(intervals), 0);
  for (int i = 0; i < intervals; ++i) replays[size_t(i)] = p.retries[size_t(i)] + int(p.diag_run >> i & 1);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  begin_with_words(h, spec, words);
  h.wait_run_end(200000);
  h.ticks(16);
  expect_prediction(h, read_log(h), p);
  expect_diag_log(h, p);
  expect_words(h, word_order(words, replays));
  expect_quiet_enables(h, "after the run");
  return h.errors();
}

// rst_n alone in mid-shift and in a capture train: both enables fall with
// the reset, before any clock edge, and the next run applies its words
int test_tp_rst_n_mid_run(const TestContext& t) {
  int errors = 0;
  for (int in_capture = 0; in_capture < 2; ++in_capture) {
    std::mt19937_64 rng(t.seed + uint64_t(in_capture));
    RunSpec spec = basic_spec(16, 2, 4, t.seed);
    make_records(spec, rng);
    std::vector<uint16_t> words = random_words(2, rng);
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    std::printf("--- rst_n %s\n", in_capture ? "in a capture train" : "in mid-shift");
    begin_with_words(h, spec, words);
    bool reached =
        in_capture ? h.wait_for([&] { return h.windows.size() == 5 && h.capture_open; }, 20000,
                                "capture train of interval 1")
                   : h.wait_for([&] { return h.shifts_this_run == 70; }, 20000, "mid-run shift");
    if (!reached) return errors + h.errors();
    expect_eq(h, "tp_en before rst_n", tp_en(h), words[1]);
    expect_eq(h, "tp_mode before rst_n", tp_mode(h), 1);
    h.set_rst_n(false);
    expect_quiet_enables(h, "at once when rst_n asserts");
    for (int edge = 0; edge < 8; ++edge) {
      h.tick();
      if (tp_en(h) || tp_mode(h)) h.error("tp_en or tp_mode high at edge " + std::to_string(edge) + " of rst_n");
    }
    h.set_rst_n(true);
    h.ticks(4);
    expect_quiet_enables(h, "after rst_n");
    expect_applied(h, "TP_APPLIED after rst_n");
    expect_eq(h, "RESULT after rst_n", h.read(kRegResult), 0);

    // A fresh run from the same image
    configure(h, spec);
    h.tp_monitor.changes.clear();
    start(h);
    h.wait_run_end(100000);
    h.ticks(16);
    RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
    expect_prediction(h, read_log(h), p);
    expect_words(h, words);
    if (h.errors()) std::printf("failing case: rst_n %s\n", in_capture ? "in capture" : "in shift");
    errors += h.errors();
  }
  return errors;
}

// A deny cancels the quiesce: no word and no tp_mode at any time
int test_tp_qdeny(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(8, 1, 2, t.seed);
  make_records(spec, rng);
  std::vector<uint16_t> words = random_words(1, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.qport[1].mode = QMode::DENY;
  h.qport[1].latency = 7;
  begin_with_words(h, spec, words);
  h.wait_run_end(50000);
  h.ticks(16);
  Log log = read_log(h);
  expect_eq(h, "RESULT", result_code(log.result), kResultAborted);
  expect_eq(h, "CAUSE", log.cause, kCauseDeny);
  expect_eq(h, "clamp_en rises", h.clamp_rise_count, 0);
  expect_eq(h, "tp_en changes", h.tp_monitor.changes.size(), 0);
  expect_eq(h, "cycles with tp_mode high", h.tp_monitor.tp_mode_cycles, 0);
  expect_applied(h, "TP_APPLIED after the cancel");
  return h.errors();
}

// No rh_ack: the exit holds rh_req high with tp_en zero from its first step
// on, and keeps the clocks under test control with no pulse, so tp_mode stays
// high while tp_en is zero and no control point can act
int test_tp_rh_ack_never(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(8, 2, 3, t.seed);
  spec.wdog_reset = 300;
  make_records(spec, rng);
  std::vector<uint16_t> words = random_words(2, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.resetctl.mode = ResetMode::NEVER_ACK;
  begin_with_words(h, spec, words);
  if (!h.wait_for([&] { return h.rh_req(); }, 50000, "rh_req")) return h.errors();
  expect_eq(h, "tp_en as rh_req rose", tp_en(h), 0);
  const uint64_t enabled_at_request = h.tp_monitor.enabled_cycles;
  uint64_t timeout_cycle = 0;
  for (int poll = 0; poll < 100 && !timeout_cycle; ++poll) {
    h.ticks(20);
    if (h.read(kRegCause) & kCauseResetTimeout) timeout_cycle = h.cycle();
  }
  if (!timeout_cycle) {
    h.error("cause 6 not logged with rh_ack never rising");
    return h.errors();
  }
  std::printf("rh_req at %llu, cause 6 seen by %llu\n", (unsigned long long)h.rh_req_rise_cycle,
              (unsigned long long)timeout_cycle);
  uint64_t pulse_a = h.last_pulse_a_cycle, pulse_b = h.last_pulse_b_cycle;
  for (int n = 0; n < 2000; ++n) {
    h.tick();
    if (tp_en(h) || !tp_mode(h) || !h.rh_req()) {
      h.error("hold left: tp_en " + std::to_string(tp_en(h)) + " tp_mode " +
              std::to_string(tp_mode(h)) + " rh_req " + std::to_string(h.rh_req()));
      break;
    }
  }
  expect_eq(h, "part_clk_a pulses in the hold", h.last_pulse_a_cycle, pulse_a);
  expect_eq(h, "part_clk_b pulses in the hold", h.last_pulse_b_cycle, pulse_b);
  expect_eq(h, "clamp_en in the hold", h.clamp_en(), 1);
  expect_eq(h, "cycles with a control point enabled after rh_req rose",
            h.tp_monitor.enabled_cycles - enabled_at_request, 0);
  expect_applied(h, "TP_APPLIED in the hold");
  expect_error_pair(h, true);
  return h.errors();
}

struct HeldRun {
  bool ended = false;
  Log log{};
};

// Waits for the exit to end, or for the safe state to hold
HeldRun finish_faulted_run(Harness& h) {
  HeldRun run;
  for (int n = 0; n < 100 && !run.ended; ++n) {
    h.ticks(200);
    uint32_t status = h.read(kRegStatus);
    run.ended = !(status & 4) && result_code(h.read(kRegResult)) != kResultRunning;
  }
  h.ticks(16);
  run.log = read_log(h);
  std::printf("RESULT %u CAUSE 0x%05x, %s\n", result_code(run.log.result), run.log.cause,
              run.ended ? "the exit ended" : "the block holds the safe state");
  return run;
}

void expect_fault_end(Harness& h, const HeldRun& run, uint32_t cause, bool safe_state_allowed) {
  if (!(run.log.cause & cause)) h.error("CAUSE lacks the expected bit");
  expect_error_pair(h, true);
  if (run.ended) {
    expect_eq(h, "RESULT", result_code(run.log.result), kResultBistFault);
    if (!h.handoff_done) h.error("reset handoff did not complete");
    expect_idle_outputs(h);
  } else if (!safe_state_allowed) {
    h.error("the run did not end");
  } else {
    expect_eq(h, "rh_req in the safe state", h.rh_req(), 1);
    expect_eq(h, "clamp_en in the safe state", h.clamp_en(), 1);
    expect_eq(h, "tp_mode in the safe state", tp_mode(h), 0);
  }
}

// One tp_en bit of the sequencer's flop held in mid-interval, against the
// word (1 on a 0 bit, or 0 on a 1 bit): a BIST fault with cause 19
int test_tp_stuck_bit(const TestContext& t) {
  int errors = 0;
  for (int stuck_value = 1; stuck_value >= 0; --stuck_value) {
    std::mt19937_64 rng(t.seed + uint64_t(stuck_value));
    const int length = 16, patterns = 4;
    RunSpec spec = basic_spec(length, 2, patterns, t.seed);
    make_records(spec, rng);
    std::vector<uint16_t> words = random_words(2, rng);
    int bit = 0;
    while (bool(words[0] >> bit & 1) == bool(stuck_value)) ++bit;
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    h.strict_timing = false;
    std::printf("--- tp_en bit %d held at %d, word 0x%04x\n", bit, stuck_value, words[0]);
    if (!h.signal_exists(kSeqTpFlop)) {
      h.error(std::string(kSeqTpFlop) + " not found in the design");
      return errors + h.errors();
    }
    begin_with_words(h, spec, words);
    if (!h.wait_for([&] { return h.shifts_this_run >= uint64_t(length + length / 2); }, 20000,
                    "second window"))
      return errors + h.errors();
    expect_eq(h, "tp_en before the fault", tp_en(h), words[0]);
    h.tp_monitor.tp_en_forced = true;
    h.mark_upset();
    if (!h.hold_bit(kSeqTpFlop, bit, stuck_value)) h.error("could not hold the tp_en bit");
    uint64_t fault_cycle = h.cycle();
    if (h.wait_for([&] { return h.rh_req(); }, 2000, "rh_req after the stuck bit")) {
      long long cycles = (long long)(h.rh_req_rise_cycle - fault_cycle);
      std::printf("bit held at cycle %llu, rh_req %lld cycles later\n",
                  (unsigned long long)fault_cycle, cycles);
      metric("bist_fault_to_rh_req_cycles", cycles);
      if (cycles > 256) h.error("BIST fault to rh_req over 256 cycles");
    }
    HeldRun run = finish_faulted_run(h);
    expect_eq(h, "RESULT", result_code(run.log.result), kResultBistFault);
    expect_fault_end(h, run, kCauseTestPoint, false);
    h.ticks(500);
    h.release_bits();
    expect_eq(h, "tp_mode after the run", tp_mode(h), 0);
    if (h.errors()) std::printf("failing case: bit %d held at %d\n", bit, stuck_value);
    errors += h.errors();
  }
  return errors;
}

// tp_mode held against the clock controller: low in mid-run, where the run
// ends as a BIST fault with cause 19, and high while idle, where the fault is
// logged without a handoff and blocks START until LOG_CLEAR
int test_tp_mode_stuck(const TestContext& t) {
  const char kOccModeFlop[] = "top.uvl_top.u_occ.tp_mode_q";
  int errors = 0;
  {
    std::mt19937_64 rng(t.seed);
    const int length = 16, patterns = 4;
    RunSpec spec = basic_spec(length, 2, patterns, t.seed);
    make_records(spec, rng);
    std::vector<uint16_t> words = random_words(2, rng);
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    h.strict_timing = false;
    if (!h.signal_exists(kOccModeFlop)) {
      h.error(std::string(kOccModeFlop) + " not found in the design");
      return h.errors();
    }
    std::printf("--- tp_mode held at 0 in mid-run\n");
    begin_with_words(h, spec, words);
    if (!h.wait_for([&] { return h.shifts_this_run >= uint64_t(length + length / 2); }, 20000,
                    "second window"))
      return h.errors();
    expect_eq(h, "tp_mode before the fault", tp_mode(h), 1);
    h.tp_monitor.tp_mode_forced = true;
    h.mark_upset();
    if (!h.hold_bit(kOccModeFlop, 0, false)) h.error("could not hold tp_mode");
    uint64_t fault_cycle = h.cycle();
    if (h.wait_for([&] { return h.rh_req(); }, 2000, "rh_req after tp_mode fell")) {
      long long cycles = (long long)(h.rh_req_rise_cycle - fault_cycle);
      std::printf("tp_mode held at cycle %llu, rh_req %lld cycles later\n",
                  (unsigned long long)fault_cycle, cycles);
      if (cycles > 256) h.error("BIST fault to rh_req over 256 cycles");
    }
    HeldRun run = finish_faulted_run(h);
    expect_fault_end(h, run, kCauseTestPoint, false);
    h.release_bits();
    errors += h.errors();
  }
  {
    std::mt19937_64 rng(t.seed + 1);
    RunSpec spec = basic_spec(8, 1, 2, t.seed + 1);
    make_records(spec, rng);
    Harness h(t.argc, t.argv, t.seed + 1, faulty(spec));
    h.strict_timing = false;
    std::printf("--- tp_mode held at 1 while idle\n");
    load_image(h, spec);
    h.power_on_reset();
    configure(h, spec);
    h.tp_monitor.tp_mode_forced = true;
    h.mark_upset();
    if (!h.hold_bit(kOccModeFlop, 0, true)) h.error("could not hold tp_mode");
    h.ticks(300);
    expect_eq(h, "rh_req with no run", h.rh_req(), 0);
    expect_eq(h, "clamp_en with no run", h.clamp_en(), 0);
    Log log = read_log(h);
    expect_eq(h, "RESULT", result_code(log.result), kResultBistFault);
    if (!(log.cause & kCauseTestPoint)) h.error("CAUSE lacks bit 19");
    expect_error_pair(h, true);
    expect_eq(h, "STATUS.START_BLOCKED", (h.read(kRegStatus) >> 17) & 1, 1);
    if (h.write(kRegCtrl, kCtrlStart)) h.error("START accepted with the fault logged");
    h.release_bits();
    h.tp_monitor.tp_mode_forced = false;
    h.ticks(8);
    if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
    h.ticks(8);
    expect_eq(h, "RESULT after LOG_CLEAR", result_code(h.read(kRegResult)), 0);
    expect_error_pair(h, false);
    errors += h.errors();
  }
  return errors;
}

// Every tp_en bit held at 1 from idle, from START and from the first shift,
// through the exit, the release of the partition reset and 1000 cycles of
// functional operation. No control point may act in any cycle.
int test_tp_stuck_all_ones(const TestContext& t) {
  int errors = 0;
  const char* const moments[] = {"while idle", "at START", "from the first shift"};
  for (int moment = 0; moment < 3; ++moment) {
    std::mt19937_64 rng(t.seed + uint64_t(moment));
    RunSpec spec = basic_spec(16, 2, 4, t.seed);
    make_records(spec, rng);
    std::vector<uint16_t> words = random_words(2, rng);
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    h.strict_timing = false;
    std::printf("--- every tp_en bit held at 1 %s\n", moments[moment]);
    if (!h.signal_exists(kSeqTpFlop)) {
      h.error(std::string(kSeqTpFlop) + " not found in the design");
      return errors + h.errors();
    }
    set_words(spec, words);
    load_image(h, spec);
    if (moment == 1)
      for (auto& q : h.qport) q.latency = 60;
    h.power_on_reset();
    configure(h, spec);
    h.tp_monitor.tp_en_forced = true;
    auto hold_all = [&] {
      h.mark_upset();
      for (int bit = 0; bit < 16; ++bit)
        if (!h.hold_bit(kSeqTpFlop, bit, true)) h.error("could not hold tp_en");
    };

    if (moment == 0) {
      hold_all();
      h.ticks(100);
      Log log = read_log(h);
      expect_eq(h, "RESULT of the fault while idle", result_code(log.result), kResultBistFault);
      if (!(log.cause & kCauseTestPoint)) h.error("CAUSE lacks bit 19");
      expect_error_pair(h, true);
      if (!h.apb(true, kRegCtrl, kCtrlStart).slverr) h.error("START accepted after the fault");
      h.ticks(2000);
      expect_eq(h, "clamp_en rises", h.clamp_rise_count, 0);
    } else {
      start(h);
      if (moment == 2 &&
          !h.wait_for([&] { return h.shifts_this_run >= 1; }, 20000, "first shift"))
        return errors + h.errors();
      hold_all();
      uint64_t fault_cycle = h.cycle();
      HeldRun run = finish_faulted_run(h);
      if (moment == 1) {
        expect_eq(h, "RESULT", result_code(run.log.result), kResultBistFault);
        if (!(run.log.cause & kCauseTestPoint)) h.error("CAUSE lacks bit 19");
        expect_eq(h, "clamp_en rises in the cancelled quiesce", h.clamp_rise_count, 0);
        expect_eq(h, "rh_req rises in the cancelled quiesce", h.rh_req_rise_count, 0);
        expect_idle_outputs(h);
      } else {
        long long cycles = (long long)(h.rh_req_rise_cycle - fault_cycle);
        std::printf("held at cycle %llu, rh_req %lld cycles later\n",
                    (unsigned long long)fault_cycle, cycles);
        if (!h.rh_req_rise_count || cycles > 256) h.error("BIST fault to rh_req over 256 cycles");
        expect_fault_end(h, run, kCauseTestPoint, false);
      }
      h.ticks(1000);
    }
    expect_eq(h, "tp_en held", tp_en(h), kAllGroups);
    expect_eq(h, "tp_mode with every tp_en bit held", tp_mode(h), 0);
    std::printf("cycles with a control point enabled: %llu, tp_mode high: %llu\n",
                (unsigned long long)h.tp_monitor.enabled_cycles,
                (unsigned long long)h.tp_monitor.tp_mode_cycles);
    h.release_bits();
    if (h.errors()) std::printf("failing case: held %s\n", moments[moment]);
    errors += h.errors();
  }
  return errors;
}

// Every bit of the sequencer's state register flipped in turn, in a window
// with a nonzero word. The block must end in a BIST fault or the safe state,
// and the monitor keeps every test-point rule, as the guard takes the exit
// itself when the sequencer never reaches it.
int run_seq_upset(const TestContext& t, int bit, int& width) {
  std::mt19937_64 rng(t.seed + uint64_t(bit));
  const int length = 16, patterns = 4;
  RunSpec spec = basic_spec(length, 2, patterns, t.seed);
  make_records(spec, rng);
  std::vector<uint16_t> words = random_words(2, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  width = h.signal_width(kSeqState);
  if (!width) {
    h.error(std::string(kSeqState) + " not found in the design");
    return h.errors();
  }
  h.strict_timing = false;
  begin_with_words(h, spec, words);
  if (!h.wait_for([&] { return h.shifts_this_run >= uint64_t(length + length / 2); }, 20000,
                  "second window"))
    return h.errors();
  h.ticks(2);
  expect_eq(h, "tp_en at the upset", tp_en(h), words[0]);
  expect_eq(h, "tp_mode at the upset", tp_mode(h), 1);
  h.mark_upset();
  if (!h.flip_bit(kSeqState, bit)) h.error("could not flip the state bit");
  uint64_t upset_cycle = h.cycle();
  if (h.wait_for([&] { return h.rh_req(); }, 2000, "rh_req after the upset")) {
    long long cycles = (long long)(h.rh_req_rise_cycle - upset_cycle);
    std::printf("upset at cycle %llu, rh_req %lld cycles later\n",
                (unsigned long long)upset_cycle, cycles);
    if (cycles > 256) h.error("BIST fault to rh_req over 256 cycles");
  }
  HeldRun run = finish_faulted_run(h);
  expect_fault_end(h, run, kCauseOneHot, true);
  h.ticks(1000);
  expect_quiet_enables(h, "at the end");
  return h.errors();
}

int test_tp_seq_upset(const TestContext& t) {
  std::vector<int> failed;
  int width = 1;
  for (int bit = 0; bit < width; ++bit) {
    std::printf("--- state bit %d\n", bit);
    if (run_seq_upset(t, bit, width)) failed.push_back(bit);
  }
  for (int bit : failed) std::printf("failed: state bit %d\n", bit);
  return int(failed.size());
}

// TP_ENABLE: owner writes while idle, refusals from the other side and in a
// run, the reset on an ownership change, and TP_APPLIED
int test_tp_enable_access(const TestContext& t) {
  Harness h(t.argc, t.argv, t.seed, PartitionConfig{200});
  Jtag jtag(h);
  h.power_on_reset();
  jtag.idle(1);
  auto owner = [&] { return h.read(kRegStatus) & 3; };

  expect_eq(h, "TP_ENABLE after reset", h.read(kTpEnableAddr), 0);
  expect_eq(h, "TP_APPLIED after reset", h.read(kTpAppliedAddr), 0);

  // APB takes ownership with TP_ENABLE, and the TAP is refused
  if (!h.write(kTpEnableAddr, 0x5A5A)) h.error("APB TP_ENABLE write refused while unowned");
  expect_eq(h, "OWNER after the APB write", owner(), 1);
  expect_eq(h, "TP_ENABLE from APB", h.read(kTpEnableAddr), 0x5A5A);
  expect_eq(h, "TP_APPLIED while idle", h.read(kTpAppliedAddr), 0);
  if (!jtag.access(true, kTpEnableAddr, 0x1111).error) h.error("TAP TP_ENABLE write accepted from the non-owner");
  expect_eq(h, "TP_ENABLE after the refused TAP write", h.read(kTpEnableAddr), 0x5A5A);

  // The TAP takes ownership with another register: TP_ENABLE returns to 0
  if (!h.write(kRegCtrl, kCtrlRelease)) h.error("APB RELEASE refused");
  expect_eq(h, "TP_ENABLE after RELEASE", h.read(kTpEnableAddr), 0x5A5A);
  if (!jtag.write(kRegMode, 1)) h.error("TAP MODE write refused while unowned");
  expect_eq(h, "OWNER after the TAP write", owner(), 2);
  expect_eq(h, "TP_ENABLE once the TAP owns", h.read(kTpEnableAddr), 0);
  if (!jtag.write(kTpEnableAddr, 0x00F0)) h.error("TAP TP_ENABLE write refused from the owner");
  expect_eq(h, "TP_ENABLE from the TAP", jtag.read(kTpEnableAddr), 0x00F0);
  if (!h.apb(true, kTpEnableAddr, 0x0F00).slverr) h.error("APB TP_ENABLE write accepted from the non-owner");
  expect_eq(h, "TP_ENABLE after the refused APB write", h.read(kTpEnableAddr), 0x00F0);

  // A manufacturing run with the TAP's word, locked for the run. It is long
  // enough at L = 200 for the TAP's accesses to land in its windows.
  const uint16_t word = 0x3C3C;
  if (!jtag.write(kRegRun, 0x00C80700)) h.error("TAP RUN write refused");
  if (!jtag.write(kTpEnableAddr, word)) h.error("TAP TP_ENABLE write refused");
  h.begin_run();
  h.tp_monitor.changes.clear();
  if (jtag.access(true, kRegCtrl, kCtrlStart).error) h.error("TAP START refused");
  if (!h.wait_for([&] { return tp_en(h) != 0; }, 20000, "the word on tp_en")) return h.errors();
  expect_eq(h, "tp_en in the manufacturing run", tp_en(h), word);
  expect_applied(h, "TP_APPLIED in the run");
  if (!jtag.access(true, kTpEnableAddr, 0x0001).error) h.error("TAP TP_ENABLE write accepted in a run");
  if (!h.apb(true, kTpEnableAddr, 0x0002).slverr) h.error("APB TP_ENABLE write accepted in a run");
  expect_eq(h, "TP_ENABLE in the run", h.read(kTpEnableAddr), word);
  h.wait_run_end(100000);
  h.ticks(16);
  expect_eq(h, "RESULT of the manufacturing run", h.read(kRegResult), kResultComplete);
  expect_words(h, {word});
  expect_eq(h, "TP_APPLIED after the run", h.read(kTpAppliedAddr), 0);
  expect_eq(h, "TP_ENABLE after the run", h.read(kTpEnableAddr), word);

  // APB takes ownership back with TP_ENABLE itself
  if (!jtag.write(kRegCtrl, kCtrlLogClear)) h.error("TAP LOG_CLEAR refused");
  if (!jtag.write(kRegCtrl, kCtrlRelease)) h.error("TAP RELEASE refused");
  if (!h.write(kTpEnableAddr, 0x8001)) h.error("APB TP_ENABLE write refused while unowned");
  expect_eq(h, "OWNER after the APB TP_ENABLE write", owner(), 1);
  expect_eq(h, "TP_ENABLE written by the new owner", h.read(kTpEnableAddr), 0x8001);
  expect_eq(h, "MODE returned to its reset value", h.read(kRegMode), 0);
  expect_eq(h, "TP_APPLIED while idle", jtag.read(kTpAppliedAddr), 0);
  return h.errors();
}

// In BIST mode the record's word applies, whatever TP_ENABLE holds
int test_tp_bist_ignores_register(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(8, 3, 2, t.seed);
  make_records(spec, rng);
  std::vector<uint16_t> words = random_words(3, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  set_words(spec, words);
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  if (!h.write(kTpEnableAddr, kAllGroups)) h.error("TP_ENABLE write refused");
  h.tp_monitor.changes.clear();
  start(h);
  h.wait_run_end(100000);
  h.ticks(16);
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  expect_prediction(h, read_log(h), p);
  expect_words(h, words);
  expect_applied(h, "TP_APPLIED after the run");
  return h.errors();
}

const bool registered = register_tests({
    {"tp_abort_launch_capture", test_tp_abort_launch_capture},
    {"tp_otp_double_bit", test_tp_otp_double_bit},
    {"tp_droop_reseed", test_tp_droop_reseed},
    {"tp_retry_order", test_tp_retry},
    {"tp_rerun_order", test_tp_diag_rerun},
    {"tp_rst_n_mid_run", test_tp_rst_n_mid_run},
    {"tp_qdeny", test_tp_qdeny},
    {"tp_rh_ack_never", test_tp_rh_ack_never},
    {"tp_stuck_bit", test_tp_stuck_bit},
    {"tp_stuck_all_ones", test_tp_stuck_all_ones},
    {"tp_mode_stuck", test_tp_mode_stuck},
    {"tp_seq_upset", test_tp_seq_upset},
    {"tp_enable_access", test_tp_enable_access},
    {"tp_bist_ignores_register", test_tp_bist_ignores_register},
});

}  // namespace

}  // namespace uvl
