// Stops, watchdogs and OTP words around the run's waits
#include <cstdio>
#include <string>

#include "tests.h"

namespace uvl {

namespace {

// A bad header cancels the quiesce while the ports are slow to answer. An
// ABORT written before the ports answer, or while they wake, is ignored: the
// run ends as a BIST fault with cause 9 alone.
int test_abort_cancel_bist_fault(const TestContext& t) {
  int errors = 0;
  for (int waking = 0; waking < 2; ++waking) {
    std::mt19937_64 rng(t.seed);
    RunSpec spec = basic_spec(8, 1, 2, t.seed);
    make_records(spec, rng);
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    load_image(h, spec);
    h.otp.image.put(0, header_word(1) ^ uint64_t(1) << 40);
    for (auto& q : h.qport) q.latency = 300;
    h.power_on_reset();
    configure(h, spec);
    start(h);
    std::printf("--- ABORT %s\n", waking ? "while the ports wake" : "before the ports answer");
    if (waking) {
      if (!h.wait_for([&] { return h.q_reqn() != 0; }, 2000, "q_reqn rising in the cancel"))
        return errors + h.errors();
      h.ticks(20);
    } else {
      if (!h.wait_for([&] { return h.otp.reads_of[0] > 0 && !h.otp.busy; }, 200, "header read"))
        return errors + h.errors();
      h.ticks(40);
      if (h.q_reqn() != 0 || !h.qport[0].acceptn) h.error("test setup: the ports already answered");
    }
    expect_eq(h, "RESULT before the ABORT", result_code(h.read(kRegResult)), kResultRunning);
    if (h.apb(true, kRegCtrl, kCtrlAbort).slverr) h.error("ABORT refused");
    StopExpect stop{kResultBistFault, kCauseBadHeader};
    stop.rh_req_rises = 0;
    stop.shifted = false;
    expect_stopped_run(h, stop);
    expect_eq(h, "quiesce requests", h.quiesce_count, 1);
    if (h.errors()) std::printf("failing case: ABORT %s\n", waking ? "while waking" : "early");
    errors += h.errors();
  }
  return errors;
}

// An uncorrectable word in the prefetch of record 1 is taken when it is
// read, early in interval 0, not when interval 1 would use it
int test_otp_prefetch_error(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int length = 40, patterns = 4;
  RunSpec spec = basic_spec(length, 2, patterns, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  const uint32_t bad_word = kRecordBase + kRecordStride + 9;
  h.otp.data_flip[bad_word] = 0x0000000400000010ull;
  h.power_on_reset();
  configure(h, spec);
  start(h);
  if (!h.wait_for([&] { return h.rh_req(); }, 20000, "rh_req after the bad word"))
    return h.errors();
  long long cycles = (long long)(h.rh_req_rise_cycle - h.otp.bad_response_cycle);
  std::printf("bad word answered at cycle %llu, rh_req %lld cycles later after %llu shifts\n",
              (unsigned long long)h.otp.bad_response_cycle, cycles,
              (unsigned long long)h.shifts_this_run);
  if (!h.otp.bad_response_cycle) h.error("the bad word was never read");
  if (cycles > 256) h.error("BIST fault to rh_req over 256 cycles");
  if (h.shifts_this_run >= uint64_t(patterns * length))
    h.error("the fault was taken in interval 1's windows, when the record was used");
  StopExpect stop{kResultBistFault, kCauseOtpUncorrectable};
  stop.shifted = h.shifts_this_run > 0;
  expect_stopped_run(h, stop);
  return h.errors();
}

// Watchdog minimums of the specification
constexpr uint32_t kWdogAnswerMin = 16;
constexpr uint32_t kWdogProgressMin = 64;

void minimum_watchdogs(RunSpec& spec) {
  spec.wdog_qch = kWdogAnswerMin;
  spec.wdog_otp = kWdogAnswerMin;
  spec.wdog_reset = kWdogAnswerMin;
  spec.wdog_progress = kWdogProgressMin;
}

// Ports, OTP and reset controller answer in the cycle they see a request
void prompt_environment(Harness& h) {
  for (auto& q : h.qport) q.latency = 1;
  h.resetctl.latency = 1;
  h.otp.latency = 1;
}

// Override tables with every group on interval 0's last pattern, random
// tables elsewhere and diagnostic tables, so windows wait on the most reads
void add_tables(RunSpec& spec, std::mt19937_64& rng) {
  const int patterns = spec.cfg.pattern_last + 1;
  for (size_t i = 0; i < spec.records.size(); ++i) {
    IntervalRecord& record = spec.records[i];
    if (i == 0) {
      record.overrides = random_override_table(2 * patterns, patterns - 2, rng);
      for (int group = 0; group < kChainGroups; ++group)
        record.overrides.push_back(OverrideEntry{
            patterns - 1, group, record.mask[size_t(group)] | uint64_t(1) << (group + 3), 0});
    } else {
      record.overrides = random_override_table(3 * patterns, patterns - 1, rng);
    }
  }
  good_diag_table(spec.cfg, spec.records, spec.part);
  place_tables(spec.records);
  good_signatures(spec.cfg, spec.records, spec.part);
}

uint32_t capture_register(const CaptureCfg& cap) {
  return uint32_t(cap.pulses_a - 1) | uint32_t(cap.pulses_b - 1) << 2 |
         uint32_t(cap.b_first) << 4 | uint32_t(cap.stagger) << 5;
}

int run_minimum_bist(const TestContext& t, const char* name, RunSpec& spec, int expected) {
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  std::printf("--- %s\n", name);
  h.strict_timing = false;
  prompt_environment(h);
  RunPrediction p = run_and_check(h, spec);
  expect_eq(h, "model result", p.result, uint32_t(expected));
  expect_eq(h, "model causes other than a mismatch", p.cause & ~kCauseMismatch, 0);
  std::printf("last shift at cycle %llu, rh_req at %llu\n", (unsigned long long)h.last_shift_cycle,
              (unsigned long long)h.rh_req_rise_cycle);
  if (h.errors()) std::printf("failing case: %s\n", name);
  return h.errors();
}

int run_minimum_mfg(const TestContext& t, const char* name, int length, int patterns,
                    const CaptureCfg& cap) {
  Harness h(t.argc, t.argv, t.seed, PartitionConfig{length});
  std::printf("--- %s\n", name);
  prompt_environment(h);
  h.power_on_reset();
  RunConfig cfg;
  cfg.mode = 1;
  cfg.shift_len = length;
  cfg.pattern_last = patterns - 1;
  const std::pair<uint32_t, uint32_t> writes[] = {
      {kRegMode, mode_register(cfg)},   {kRegRun, run_register(cfg)},
      {kRegCapture, capture_register(cap)}, {kRegWdogQch, kWdogAnswerMin},
      {kRegWdogOtp, kWdogAnswerMin},    {kRegWdogReset, kWdogAnswerMin},
      {kRegWdogProgress, kWdogProgressMin}};
  for (const auto& write : writes)
    if (!h.write(write.first, write.second))
      h.error("write of " + std::to_string(write.first) + " refused");
  start(h);
  h.wait_run_end(400000);
  h.ticks(16);
  Log log = read_log(h);
  expect_eq(h, "RESULT", log.result, kResultComplete);
  expect_eq(h, "CAUSE", log.cause, 0);
  expect_error_pair(h, false);
  expect_idle_outputs(h);
  if (!h.handoff_done) h.error("reset handoff did not complete");
  if (h.errors()) std::printf("failing case: %s\n", name);
  return h.errors();
}

// Fault-free runs with every watchdog at its minimum and an environment that
// answers at once, so only the block's own part of each wait counts. BIST
// runs with override and diagnostic tables at L = 1 and L = 200, a
// diagnostic re-run that reads a word per pattern, a retry that passes and
// manufacturing runs must end as the model predicts, never as a BIST fault.
int test_progress_fault_free(const TestContext& t) {
  int errors = 0;
  {
    std::mt19937_64 rng(t.seed);
    RunSpec spec = basic_spec(1, 2, 4, t.seed);
    spec.cfg.diag_en = true;
    minimum_watchdogs(spec);
    make_records(spec, rng);
    add_tables(spec, rng);
    errors += run_minimum_bist(t, "BIST, L = 1, tables", spec, kResultPass);
  }
  {
    std::mt19937_64 rng(t.seed + 1);
    RunSpec spec = basic_spec(200, 2, 2, t.seed);
    spec.cfg.diag_en = true;
    minimum_watchdogs(spec);
    make_records(spec, rng);
    add_tables(spec, rng);
    errors += run_minimum_bist(t, "BIST, L = 200, tables", spec, kResultPass);
  }
  {
    // A stuck flop in every capture fails both intervals, and each re-run
    // waits for a diagnostic word in every window
    std::mt19937_64 rng(t.seed + 2);
    RunSpec spec = basic_spec(3, 2, 4, t.seed);
    spec.cfg.diag_en = true;
    minimum_watchdogs(spec);
    make_records(spec, rng);
    add_tables(spec, rng);
    bool found = false;
    for (int attempt = 0; attempt < 200 && !found; ++attempt) {
      Fault fault{Fault::Kind(rng() % 2), int(rng() % kNumChains), int(rng() % 3), 0, 1 << 30};
      spec.faults = {fault};
      RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
      found = p.result == kResultFail && p.diag_run == 3 && !p.x_reached_diag;
    }
    if (!found) {
      std::printf("ERROR test setup: no fault re-runs both intervals\n");
      ++errors;
    }
    errors += run_minimum_bist(t, "BIST, L = 3, diagnostic re-runs", spec, kResultFail);
  }
  {
    std::mt19937_64 rng(t.seed + 3);
    const int patterns = 4;
    RunSpec spec = basic_spec(8, 3, patterns, t.seed);
    spec.cfg.retry_limit = 2;
    minimum_watchdogs(spec);
    make_records(spec, rng);
    pick_intermittent_fault(spec, rng, 1, patterns, 2 * patterns - 1);
    errors += run_minimum_bist(t, "BIST, L = 8, a retry that passes", spec, kResultIntermittent);
  }
  errors += run_minimum_mfg(t, "manufacturing, L = 4", 4, 3, CaptureCfg{4, 4, false, 6});
  errors += run_minimum_mfg(t, "manufacturing, L = 200", 200, 2, CaptureCfg{1, 1, false, 0});
  return errors;
}

// The boundary window into interval 1 waits for record 1 and for the eight
// override entries of interval 0's last pattern, every word 60 cycles late,
// with WDOG_PROGRESS at its minimum of 64 cycles. The OTP answers each word
// well within WDOG_OTP, so the run must not time out.
int test_progress_table_wait(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int patterns = 2;
  RunSpec spec = basic_spec(4, 2, patterns, t.seed);
  spec.wdog_progress = kWdogProgressMin;
  make_records(spec, rng);
  for (int group = 0; group < kChainGroups; ++group)
    spec.records[0].overrides.push_back(OverrideEntry{
        patterns - 1, group, spec.records[0].mask[size_t(group)] | uint64_t(1) << group, 0});
  place_tables(spec.records);
  good_signatures(spec.cfg, spec.records, spec.part);
  int errors = 0;
  for (int late = 0; late < 2; ++late) {
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    h.strict_timing = false;
    const IntervalRecord& record = spec.records[0];
    for (int word = 0; late && word < 2 * record.override_count; ++word)
      h.otp.latency_of[record.override_addr + uint32_t(word)] = 60;
    for (uint32_t word = 0; late && word < kRecordWords; ++word)
      h.otp.latency_of[kRecordBase + kRecordStride + word] = 60;
    std::printf("--- table and record 1 %s\n", late ? "60 cycles late" : "on time");
    RunPrediction p = run_and_check(h, spec);
    expect_eq(h, "model result", p.result, kResultPass);
    std::printf("first to last shift %llu cycles\n",
                (unsigned long long)(h.last_shift_cycle - h.first_shift_cycle));
    if (h.errors()) std::printf("failing case: words %s\n", late ? "late" : "on time");
    errors += h.errors();
  }
  return errors;
}

// SECDED corner words: a flipped overall check bit (syndrome 0) in record 0
// is corrected and counted, and three data bits whose syndrome lands above
// 71 in the prefetch of record 1 are uncorrectable
int test_otp_secded_corners(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(40, 2, 4, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));

  // Data bits at code positions 71, 3 and 12 give syndrome 72
  uint64_t flips = 0;
  for (int bit = 0; bit < 64; ++bit) {
    int position = secded_data_position(bit);
    if (position == 71 || position == 3 || position == 12) flips |= uint64_t(1) << bit;
  }
  const uint32_t bad_word = kRecordBase + kRecordStride + 2;
  const uint64_t data = build_image(spec.records, 2).word(bad_word);
  DecodeResult decoded = secded_decode(data ^ flips, secded_encode(data));
  if (__builtin_popcountll(flips) != 3 || !decoded.uncorrectable)
    h.error("test setup: the model does not call the three-bit word uncorrectable");
  DecodeResult overall = secded_decode(data, secded_encode(data) ^ 0x80);
  if (!overall.corrected || overall.uncorrectable)
    h.error("test setup: the model does not correct check bit 7");

  load_image(h, spec);
  const uint32_t corrected_word = kRecordBase + 1;
  h.otp.check_flip[corrected_word] = 0x80;
  h.otp.data_flip[bad_word] = flips;
  h.power_on_reset();
  configure(h, spec);
  start(h);
  if (!h.wait_for([&] { return h.rh_req(); }, 20000, "rh_req after the three-bit word"))
    return h.errors();
  long long cycles = (long long)(h.rh_req_rise_cycle - h.otp.bad_response_cycle);
  std::printf("first injected answer at cycle %llu, rh_req %lld cycles later\n",
              (unsigned long long)h.otp.bad_response_cycle, cycles);
  if (cycles > 256) h.error("BIST fault to rh_req over 256 cycles");
  StopExpect stop{kResultBistFault, kCauseOtpUncorrectable};
  stop.shifted = h.shifts_this_run > 0;
  Log log = expect_stopped_run(h, stop);
  expect_eq(h, "OTP_STATUS", log.otp_status, 1u << 16 | uint32_t(h.otp.reads_of[corrected_word]));
  expect_eq(h, "reads of the corrected word", h.otp.reads_of[corrected_word], 1);
  return h.errors();
}

// A port slow to wake at the end of a run: the run stays active, RESULT
// reads running and START is refused until every q_acceptn is high again
int test_qch_wake_slow(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(8, 1, 3, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  begin(h, spec);
  if (!h.wait_for([&] { return h.clamp_en(); }, 2000, "clamp_en")) return h.errors();
  h.qport[1].latency = 400;
  if (!h.wait_for([&] { return h.q_reqn() != 0; }, 20000, "q_reqn rising at the end"))
    return h.errors();
  h.ticks(100);
  if (h.qport[1].acceptn) h.error("test setup: port 1 woke early");
  expect_eq(h, "STATUS.RUN_ACTIVE while port 1 wakes", (h.read(kRegStatus) >> 2) & 1, 1);
  expect_eq(h, "RESULT while port 1 wakes", result_code(h.read(kRegResult)), kResultRunning);
  if (h.write(kRegCtrl, kCtrlStart)) h.error("START accepted while port 1 wakes");
  if (h.write(kRegMode, 0)) h.error("MODE write accepted while port 1 wakes");
  if (!h.wait_for([&] { return h.qport[1].acceptn; }, 1000, "port 1 awake")) return h.errors();
  h.wait_run_end(2000);
  h.ticks(16);
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  expect_prediction(h, read_log(h), p);
  expect_eq(h, "model result", p.result, kResultPass);
  expect_idle_outputs(h);
  return h.errors();
}

// A droop warning that drops for less than DROOP.RESUME and comes back keeps
// the pause going. Shifting resumes only RESUME cycles after the last fall,
// and a flickering warning whose pause outlasts DROOP.LIMIT aborts the run.
int test_droop_flicker(const TestContext& t) {
  int errors = 0;
  for (int over_limit = 0; over_limit < 2; ++over_limit) {
    std::mt19937_64 rng(t.seed);
    RunSpec spec = basic_spec(16, 1, 6, t.seed);
    spec.droop = (over_limit ? 600u : 4000u) << 16 | 64;
    make_records(spec, rng);
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    h.strict_timing = false;
    begin(h, spec);
    std::printf("--- flicker %s DROOP.LIMIT\n", over_limit ? "over" : "under");
    if (!h.wait_for([&] { return h.shifts_this_run == 30; }, 20000, "mid-window shift"))
      return errors + h.errors();
    uint64_t droop_cycle = h.cycle();
    uint64_t paused = 0;
    for (int flicker = 0; flicker < (over_limit ? 12 : 8) && !h.rh_req_rise_count; ++flicker) {
      h.droop_warn = true;
      h.ticks(50);
      if (flicker == 0) paused = h.shifts_this_run;
      h.droop_warn = false;
      h.ticks(40);
      if (h.shifts_this_run != paused) {
        h.error("shifting resumed after 40 cycles of a low warning, under DROOP.RESUME");
        break;
      }
    }
    if (over_limit) {
      if (h.wait_for([&] { return h.rh_req_rise_count > 0; }, 2000, "rh_req of the droop abort")) {
        long long cycles = (long long)(h.rh_req_rise_cycle - droop_cycle);
        std::printf("pause start to rh_req %lld cycles (LIMIT 600)\n", cycles);
        if (cycles < 600) h.error("run aborted before DROOP.LIMIT cycles of pause");
      }
      StopExpect stop{kResultAborted, kCauseDroop};
      stop.max_cycles = 20000;
      expect_stopped_run(h, stop);
    } else {
      uint64_t fall = h.cycle() - 40;
      h.wait_for([&] { return h.shifts_this_run > paused; }, 1000, "shifting after the flicker");
      uint64_t resume = h.last_shift_cycle - fall;
      std::printf("first shift %llu cycles after the last fall\n", (unsigned long long)resume);
      if (resume < 64) h.error("shifting resumed before DROOP.RESUME cycles after the last fall");
      h.wait_run_end(100000);
      h.ticks(16);
      RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
      expect_prediction(h, read_log(h), p);
      expect_eq(h, "model result", p.result, kResultPass);
      expect_idle_outputs(h);
    }
    if (h.errors()) std::printf("failing case: flicker %s the limit\n", over_limit ? "over" : "under");
    errors += h.errors();
  }
  return errors;
}

// An override entry that the OTP never answers while a window waits for
// it: an OTP timeout within WDOG_OTP, then the normal exit
int test_otp_table_no_answer(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(12, 2, 4, t.seed);
  spec.wdog_otp = 100;
  make_records(spec, rng);
  for (int group = 0; group < 3; ++group)
    spec.records[1].overrides.push_back(
        OverrideEntry{2, group, spec.records[1].mask[size_t(group)], 0});
  place_tables(spec.records);
  good_signatures(spec.cfg, spec.records, spec.part);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  load_image(h, spec);
  const uint32_t silent_word = spec.records[1].override_addr + 3;
  h.otp.silent.insert(silent_word);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  if (!h.wait_for([&] { return h.otp.reads_of[silent_word] > 0; }, 20000, "read of the silent word"))
    return h.errors();
  uint64_t read_cycle = h.cycle();
  if (!h.wait_for([&] { return h.rh_req(); }, 1000, "rh_req after the OTP timeout"))
    return h.errors();
  long long cycles = (long long)(h.rh_req_rise_cycle - read_cycle);
  std::printf("silent word read at cycle %llu, rh_req %lld cycles later, after %llu shifts\n",
              (unsigned long long)read_cycle, cycles, (unsigned long long)h.shifts_this_run);
  if (cycles < 100) h.error("OTP timeout before WDOG_OTP cycles");
  if (cycles > 100 + 256) h.error("OTP timeout to rh_req over 256 cycles");
  StopExpect stop{kResultBistFault, kCauseOtpTimeout};
  stop.shifted = h.shifts_this_run > 0;
  expect_stopped_run(h, stop);
  return h.errors();
}

// One port denies while the other never answers, the deny coming early or
// late in the wait. The quiesce cancel waits for the silent port until
// WDOG_QCH runs out, and that timeout clamps the partition and takes the
// exit: aborted, with the deny and the timeout logged, and the run ends.
int test_qdeny_no_answer(const TestContext& t) {
  int errors = 0;
  for (int deny_latency : {7, 100, 150, 190}) {
    std::mt19937_64 rng(t.seed);
    RunSpec spec = basic_spec(8, 1, 2, t.seed);
    spec.wdog_qch = 200;
    make_records(spec, rng);
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    load_image(h, spec);
    h.qport[0].mode = QMode::NO_ANSWER;
    h.qport[1].mode = QMode::DENY;
    h.qport[1].latency = deny_latency;
    h.clamp_on_timeout_with_deny = true;
    h.power_on_reset();
    configure(h, spec);
    start(h);
    std::printf("--- deny %d cycles after q_reqn fell\n", deny_latency);
    StopExpect stop{kResultAborted, kCauseDeny | kCauseQchTimeout};
    stop.shifted = false;
    stop.max_cycles = 20000;
    expect_stopped_run(h, stop);
    expect_eq(h, "clamp_en rises", h.clamp_rise_count, 1);
    expect_eq(h, "shift pulses", h.shifts_this_run, 0);
    if (h.errors()) std::printf("failing case: deny after %d cycles\n", deny_latency);
    errors += h.errors();
  }
  return errors;
}

// ABORT early or late in a quiesce that one port never answers. The abort
// cancels the quiesce, the cancel runs into the Q-channel timeout, and that
// timeout clamps and takes the exit. An ABORT is logged by the way the run
// ends, so the result is aborted with causes 1 and 4.
int test_abort_quiesce_no_answer(const TestContext& t) {
  int errors = 0;
  for (int delay : {20, 100, 150}) {
    std::mt19937_64 rng(t.seed);
    RunSpec spec = basic_spec(8, 1, 2, t.seed);
    spec.wdog_qch = 200;
    make_records(spec, rng);
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    load_image(h, spec);
    h.qport[0].mode = QMode::NO_ANSWER;
    h.power_on_reset();
    configure(h, spec);
    start(h);
    std::printf("--- ABORT %d cycles after START\n", delay);
    h.ticks(delay);
    if (h.clamp_en()) h.error("test setup: clamp_en up before the ABORT");
    if (h.apb(true, kRegCtrl, kCtrlAbort).slverr) h.error("ABORT refused");
    StopExpect stop{kResultAborted, kCauseAbort | kCauseQchTimeout};
    stop.shifted = false;
    stop.max_cycles = 20000;
    expect_stopped_run(h, stop);
    expect_eq(h, "clamp_en rises", h.clamp_rise_count, 1);
    if (h.errors()) std::printf("failing case: ABORT after %d cycles\n", delay);
    errors += h.errors();
  }
  return errors;
}

// A deny cancels the quiesce and the other port, which had accepted, never
// wakes. The wake-up wait runs out and is logged, the run ends as aborted
// without clamp or handoff, the partition stays unclamped afterwards, and
// after LOG_CLEAR the next run passes.
int test_qdeny_no_wake(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(8, 1, 2, t.seed);
  spec.wdog_qch = 200;
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  h.qport[0].mode = QMode::NO_WAKE;
  h.qport[1].mode = QMode::DENY;
  h.qport[1].latency = 7;
  h.power_on_reset();
  configure(h, spec);
  start(h);
  h.wait_run_end(20000);
  h.ticks(16);
  Log log = read_log(h);
  expect_eq(h, "RESULT", result_code(log.result), kResultAborted);
  expect_eq(h, "CAUSE", log.cause, kCauseDeny | kCauseQchTimeout);
  expect_error_pair(h, true);

  // Nothing may clamp the partition after the run has ended
  for (int n = 0; n < 2000; ++n) {
    h.tick();
    if (h.clamp_en() || h.rh_req() || h.q_reqn() != (1u << kNumQPorts) - 1) {
      h.error("clamp_en, rh_req or q_reqn moved after the run ended");
      break;
    }
  }
  expect_eq(h, "clamp_en rises", h.clamp_rise_count, 0);
  expect_eq(h, "rh_req rises", h.rh_req_rise_count, 0);

  h.qport[0] = QPortModel{};
  h.qport[1] = QPortModel{};
  if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
  RunPrediction p = run_and_check(h, spec, false, 50000);
  expect_eq(h, "model result", p.result, kResultPass);
  return h.errors();
}

const bool registered = register_tests({
    {"abort_cancel_bist_fault", test_abort_cancel_bist_fault},
    {"otp_prefetch_error", test_otp_prefetch_error},
    {"progress_fault_free", test_progress_fault_free},
    {"progress_table_wait", test_progress_table_wait},
    {"otp_secded_corners", test_otp_secded_corners},
    {"qch_wake_slow", test_qch_wake_slow},
    {"droop_flicker", test_droop_flicker},
    {"otp_table_no_answer", test_otp_table_no_answer},
    {"qdeny_no_answer", test_qdeny_no_answer},
    {"abort_quiesce_no_answer", test_abort_quiesce_no_answer},
    {"qdeny_no_wake", test_qdeny_no_wake},
});

}  // namespace

}  // namespace uvl
