// A retry left unclassified by an abort or a BIST fault during its replay
#include <cstdio>

#include "tests.h"

namespace uvl {

namespace {

// Interval 0 mismatches on its first attempt only, so a retry is ordered.
// During the replay either an ABORT is written or record 0 reads back with an
// uncorrectable word. The run ends before the replay's compare, so interval 0
// has no class, and CAUSE holds cause 0 and the stop's cause, without cause 16.
int run_replay_stop(const TestContext& t, bool otp_error) {
  std::mt19937_64 rng(t.seed);
  const int patterns = 2, intervals = 2, length = 8;
  RunSpec spec = basic_spec(length, intervals, patterns, t.seed);
  spec.cfg.retry_limit = 1;
  make_records(spec, rng);
  bool found = false;
  for (int attempt = 0; attempt < 256 && !found; ++attempt) {
    Fault fault{Fault::Kind(rng() % 2), int(rng() % kNumChains), int(rng() % length), 0,
                patterns - 1};
    if (bit_of(spec.records[0].mask, fault.chain)) continue;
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

  // Record 0 is read once at the start and again by the replay
  const uint32_t record_word = kRecordBase + 2;
  if (!h.wait_for([&] { return h.otp.reads_of[record_word] >= 1; }, 100000, "record 0 read"))
    return h.errors();
  if (otp_error) {
    h.ticks(50);
    h.otp.data_flip[record_word] = 0x0000100000000200ull;
  } else {
    if (!h.wait_for([&] { return h.otp.reads_of[record_word] >= 2; }, 200000, "replay of record 0"))
      return h.errors();
    if (!h.write(kRegCtrl, kCtrlAbort)) h.error("ABORT refused");
  }
  StopExpect stop;
  stop.result = otp_error ? kResultBistFault : kResultAborted;
  stop.cause = kCauseMismatch | (otp_error ? kCauseOtpUncorrectable : kCauseAbort);
  stop.max_cycles = 200000;
  expect_stopped_run(h, stop);
  if (h.otp.reads_of[record_word] < 2) h.error("the retry never read record 0 again");
  return h.errors();
}

int test_retry_replay_abort(const TestContext& t) { return run_replay_stop(t, false); }

int test_retry_replay_uncorrectable(const TestContext& t) { return run_replay_stop(t, true); }

const bool registered = register_tests({
    {"retry_replay_abort", test_retry_replay_abort},
    {"retry_replay_uncorrectable", test_retry_replay_uncorrectable},
});

}  // namespace

}  // namespace uvl
