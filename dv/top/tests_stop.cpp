// Stops that meet a BIST fault found in the OTP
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
    expect_eq(h, "RESULT before the ABORT", h.read(kRegResult) & 7, kResultRunning);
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

const bool registered = register_tests({
    {"abort_cancel_bist_fault", test_abort_cancel_bist_fault},
    {"otp_prefetch_error", test_otp_prefetch_error},
});

}  // namespace

}  // namespace uvl
