// OTP reads left unanswered across runs
#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "tests.h"

namespace uvl {

namespace {

// Reads lost across runs

constexpr uint32_t kShortWdogOtp = 100;
constexpr uint32_t kLongWdogOtp = 1024;
constexpr uint64_t kStartSlack = 8;
constexpr uint64_t kExitLimit = 256;
// Cycle watchdog of each run, so that a hang fails at once
constexpr uint64_t kRunCycles = 20000;
constexpr uint32_t kFourthRead = kRecordBase + 2;  // record 0 word 2

RunSpec small_spec(uint64_t seed, std::mt19937_64& rng) {
  RunSpec spec = basic_spec(4, 1, 2, seed);
  spec.wdog_otp = kShortWdogOtp;
  make_records(spec, rng);
  return spec;
}

int read_position(const Harness& h, uint32_t addr) {
  auto found = std::find(h.otp.read_order.begin(), h.otp.read_order.end(), addr);
  return found == h.otp.read_order.end() ? -1 : int(found - h.otp.read_order.begin()) + 1;
}

// First run, whose read of lost is not answered: an OTP timeout WDOG_OTP
// cycles after the request and the exit. Returns the request cycle, 0 when
// the read never came.
uint64_t first_run_times_out(Harness& h, const RunSpec& spec, uint32_t lost) {
  h.otp.latency = 1;
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  h.cycle_limit = h.cycle() + kRunCycles;
  if (!h.wait_for([&] { return h.otp.reads_of[lost] > 0; }, 2000, "read of the lost word")) return 0;
  const uint64_t request = h.cycle();
  std::printf("first run: read %d (0x%04x) at cycle %llu is not answered\n", read_position(h, lost), lost,
              (unsigned long long)request);
  if (h.wait_for([&] { return h.rh_req(); }, kShortWdogOtp + kExitLimit + 16, "rh_req after the OTP timeout")) {
    const long long cycles = (long long)(h.rh_req_rise_cycle - request);
    std::printf("first run: rh_req %lld cycles after the request\n", cycles);
    if (cycles < kShortWdogOtp) h.error("first run: OTP timeout before WDOG_OTP cycles");
    if (cycles > kShortWdogOtp + kExitLimit) h.error("first run: OTP timeout to rh_req over 256 cycles");
  }
  StopExpect stop{kResultBistFault, kCauseOtpTimeout};
  stop.shifted = false;
  stop.max_cycles = 4000;
  expect_stopped_run(h, stop);
  return request;
}

// LOG_CLEAR, WDOG_OTP back to 1024 and START
void start_second_run(Harness& h, RunSpec& spec) {
  if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
  spec.wdog_otp = kLongWdogOtp;
  configure(h, spec);
  start(h);
  h.cycle_limit = h.cycle() + kRunCycles;
}

// The second run ends as the model predicts, with the harness's checks of
// the handoff
void expect_second_run_passes(Harness& h, const RunSpec& spec) {
  const RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  h.wait_run_end(kRunCycles - 1000);
  h.ticks(16);
  expect_prediction(h, read_log(h), p);
  expect_eq(h, "model result of the second run", p.result, kResultPass);
  expect_idle_outputs(h);
  if (!h.handoff_done && h.rh_req_rise_count) h.error("second run: reset handoff did not complete");
  if (h.otp.read_order.empty() || h.otp.read_order.front() != 0)
    h.error("second run: the first read is not its own header read");
}

// The lost read is never answered. The second run issues no read and times
// out WDOG_OTP cycles after its START, then leaves through the exit.
int run_lost_read(const TestContext& t, uint32_t lost) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = small_spec(t.seed, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.otp.silent.insert(lost);
  if (!first_run_times_out(h, spec, lost)) return h.errors();

  start_second_run(h, spec);
  const uint64_t start_cycle = h.start_cycle;
  if (h.wait_for([&] { return h.rh_req(); }, kLongWdogOtp + kStartSlack + kExitLimit,
                 "rh_req of the second run's OTP timeout")) {
    const long long cycles = (long long)(h.rh_req_rise_cycle - start_cycle);
    std::printf("second run: rh_req %lld cycles after START\n", cycles);
    if (cycles < kLongWdogOtp) h.error("second run: OTP timeout before WDOG_OTP cycles from START");
  }
  StopExpect stop{kResultBistFault, kCauseOtpTimeout};
  stop.shifted = false;
  stop.max_cycles = 4000;
  expect_stopped_run(h, stop);
  expect_eq(h, "OTP reads of the second run", h.otp.read_order.size(), 0);
  return h.errors();
}

int test_otp_lost_header(const TestContext& t) { return run_lost_read(t, 0); }

int test_otp_lost_record_word(const TestContext& t) { return run_lost_read(t, kFourthRead); }

// The lost read is answered while the second run waits, answer cycles after
// its request but no sooner than soonest cycles after the second START. The
// second run drops that answer, reads its own header and passes.
int run_lost_read_late(const TestContext& t, uint64_t answer_after_request, uint64_t soonest) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = small_spec(t.seed, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.otp.latency_of[kFourthRead] = 1 << 30;  // answered by hand below
  const uint64_t request = first_run_times_out(h, spec, kFourthRead);
  if (!request) return h.errors();

  start_second_run(h, spec);
  h.otp.latency_of.erase(kFourthRead);
  if (!h.otp.busy || h.otp.pending_addr != kFourthRead || !h.otp.read_order.empty()) {
    h.error("the lost read is not the one outstanding at the second START");
    return h.errors();
  }
  const uint64_t answer = std::max(request + answer_after_request, h.start_cycle + soonest);
  h.otp.countdown = int(answer - h.cycle());
  std::printf("lost read answered at cycle %llu, %llu cycles after its request and %llu after START\n",
              (unsigned long long)answer, (unsigned long long)(answer - request),
              (unsigned long long)(answer - h.start_cycle));
  expect_second_run_passes(h, spec);
  return h.errors();
}

int test_otp_lost_read_late(const TestContext& t) { return run_lost_read_late(t, 300, 32); }

// Answered 32 cycles before the second run's own bound, long after the
// first run's bound for that read
int test_otp_lost_read_near_bound(const TestContext& t) { return run_lost_read_late(t, 0, kLongWdogOtp - 32); }

// An ABORT while a read is outstanding that the OTP answers 600 cycles after
// its request, within WDOG_OTP. The next run starts at once, waits for that
// answer, drops it and passes with no OTP timeout.
int test_otp_abort_read_outstanding(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = small_spec(t.seed, rng);
  spec.wdog_otp = kLongWdogOtp;
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.otp.latency = 1;
  h.otp.latency_of[kFourthRead] = 600;
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  h.cycle_limit = h.cycle() + kRunCycles;
  if (!h.wait_for([&] { return h.otp.reads_of[kFourthRead] > 0; }, 2000, "read of the slow word"))
    return h.errors();
  const uint64_t request = h.cycle();
  h.otp.latency_of.erase(kFourthRead);
  if (!h.wait_for([&] { return h.clamp_en(); }, 400, "clamp_en")) return h.errors();
  if (h.apb(true, kRegCtrl, kCtrlAbort).slverr) h.error("ABORT refused");
  StopExpect stop{kResultAborted, kCauseAbort};
  stop.shifted = false;
  stop.max_cycles = 2000;
  expect_stopped_run(h, stop);

  if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
  start(h);
  h.cycle_limit = h.cycle() + kRunCycles;
  std::printf("slow read requested at cycle %llu, next START at %llu\n", (unsigned long long)request,
              (unsigned long long)h.start_cycle);
  if (!h.otp.busy || h.otp.pending_addr != kFourthRead)
    h.error("the slow read was answered before the next START, so the case was not reached");
  expect_second_run_passes(h, spec);
  return h.errors();
}

const bool registered = register_tests({
    {"otp_lost_header", test_otp_lost_header},
    {"otp_lost_record_word", test_otp_lost_record_word},
    {"otp_lost_read_late", test_otp_lost_read_late},
    {"otp_lost_read_near_bound", test_otp_lost_read_near_bound},
    {"otp_abort_read_outstanding", test_otp_abort_read_outstanding},
});

}  // namespace

}  // namespace uvl
