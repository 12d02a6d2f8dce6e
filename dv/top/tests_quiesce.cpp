// Quiesce cancels and Q-channel timeouts that meet in one entry
#include <cstdio>

#include "tests.h"

namespace uvl {

// Safe-state delay of the block's own self-check (Isolation, Exit)
constexpr uint64_t kSafeStateCycles = 128;

// After the run the partition must stay functional for longer than the
// safe-state delay, because a late safe state is the failure we look for
void expect_functional_after(Harness& h) {
  h.ticks(int(4 * kSafeStateCycles));
  expect_idle_outputs(h);
  if (result_code(h.read(kRegResult)) == kResultRunning)
    h.error("RESULT reads running after the run");
  expect_eq(h, "STATUS.RUN_ACTIVE after the run", (h.read(kRegStatus) >> 2) & 1, 0);
}

// The run after LOG_CLEAR, with every port accepting, must start and pass
void expect_next_run(Harness& h, RunSpec& spec) {
  for (auto& q : h.qport) {
    q.mode = QMode::ACCEPT;
    q.latency = 3;
    q.wake_latency = -1;
  }
  h.qch_timeout_clamp = false;
  if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
  h.ticks(8);
  RunPrediction p = run_and_check(h, spec, false, 50000);
  expect_eq(h, "model result of the next run", p.result, kResultPass);
  expect_error_pair(h, false);
}

namespace {

constexpr uint32_t kWdogQch = 200;

uint64_t wait_quiesce(Harness& h) {
  h.wait_for([&] { return h.q_reqn() == 0; }, 200, "q_reqn low");
  return h.cycle();
}

// Port 0 accepts and never wakes, port 1 denies. The cancel raises q_reqn,
// the wake-up times out and is logged, and the run ends as a cancel.
int test_cancel_wake_timeout(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(8, 1, 2, t.seed);
  spec.wdog_qch = kWdogQch;
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  h.qport[0].mode = QMode::NO_WAKE;
  h.qport[1].mode = QMode::DENY;
  h.qport[1].latency = 7;
  h.power_on_reset();
  configure(h, spec);
  start(h);
  StopExpect stop{kResultAborted, kCauseDeny | kCauseQchTimeout};
  stop.rh_req_rises = 0;
  stop.shifted = false;
  expect_stopped_run(h, stop);
  expect_eq(h, "quiesce requests", h.quiesce_count, 1);
  expect_eq(h, "port 1 QDENY released", h.qport[1].deny, 0);
  expect_functional_after(h);
  expect_eq(h, "clamp_en rises", h.clamp_rise_count, 0);
  expect_eq(h, "rh_req rises", h.rh_req_rise_count, 0);
  return h.errors();
}

// Port 0 never answers and port 1 denies late in the quiesce, or an ABORT
// comes late. The answer wait keeps the bound of its q_reqn edge, so the
// Q-channel timeout takes the exit and the handoff completes.
int run_late_silent_port(const TestContext& t, bool abort) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(8, 1, 2, t.seed);
  spec.wdog_qch = kWdogQch;
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  h.qport[0].mode = QMode::NO_ANSWER;
  if (!abort) {
    h.qport[1].mode = QMode::DENY;
    h.qport[1].latency = 150;
  }
  h.power_on_reset();
  configure(h, spec);
  start(h);
  uint64_t quiesce_cycle = wait_quiesce(h);
  if (abort) {
    h.ticks(130);
    if (!h.write(kRegCtrl, kCtrlAbort)) h.error("ABORT refused");
  }
  StopExpect stop{kResultAborted, (abort ? kCauseAbort : kCauseDeny) | kCauseQchTimeout};
  stop.shifted = false;
  stop.max_cycles = 20000;
  expect_stopped_run(h, stop);
  expect_eq(h, "clamp_en rises", h.clamp_rise_count, 1);
  if (h.rh_req_rise_count) {
    long long cycles = (long long)(h.rh_req_rise_cycle - quiesce_cycle) - kWdogQch;
    std::printf("Q-channel timeout to rh_req %lld cycles\n", cycles);
    if (cycles > 256) h.error("Q-channel timeout to rh_req over 256 cycles");
  }
  expect_functional_after(h);
  expect_next_run(h, spec);
  return h.errors();
}

int test_deny_late_silent_port(const TestContext& t) { return run_late_silent_port(t, false); }

int test_abort_late_silent_port(const TestContext& t) { return run_late_silent_port(t, true); }

// Port 1 denies at once and port 0 accepts at every latency around WDOG_QCH.
// An accept that comes in time ends in the cancel, a later one in the
// Q-channel timeout exit, and either way the partition ends functional.
int test_deny_answer_at_bound(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(8, 1, 2, t.seed);
  spec.wdog_qch = kWdogQch;
  make_records(spec, rng);
  int errors = 0;
  int cancels = 0;
  int exits = 0;
  bool exit_seen = false;
  for (int latency = int(kWdogQch) - 8; latency <= int(kWdogQch) + 24; ++latency) {
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    load_image(h, spec);
    h.qch_timeout_clamp = true;
    h.qport[0].latency = latency;
    h.qport[1].mode = QMode::DENY;
    h.qport[1].latency = 7;
    h.power_on_reset();
    configure(h, spec);
    start(h);
    wait_quiesce(h);

    // Only the accept is late, the wake-up is quick
    h.wait_for([&] { return !h.qport[0].acceptn; }, uint64_t(latency) + 16, "accept of port 0");
    h.qport[0].latency = 3;
    h.wait_run_end(20000);
    h.ticks(16);
    Log log = read_log(h);
    bool timeout = (log.cause & kCauseQchTimeout) != 0;
    std::printf("accept latency %d: %s\n", latency, timeout ? "timeout exit" : "cancel");
    expect_eq(h, "RESULT", result_code(log.result), kResultAborted);
    expect_eq(h, "CAUSE", log.cause, kCauseDeny | (timeout ? kCauseQchTimeout : 0));
    expect_eq(h, "rh_req rises", h.rh_req_rise_count, timeout ? 1 : 0);
    expect_eq(h, "clamp_en rises", h.clamp_rise_count, timeout ? 1 : 0);
    if (timeout && (h.resetctl.ack || h.resetctl.seen_req)) h.error("handoff did not complete");
    if (!timeout && exit_seen) h.error("a cancel after a shorter latency took the exit");
    exit_seen = exit_seen || timeout;
    (timeout ? exits : cancels) += 1;
    expect_error_pair(h, true);
    expect_functional_after(h);
    errors += h.errors();
  }
  std::printf("%d cancels, %d timeout exits\n", cancels, exits);
  if (!cancels || !exits) {
    std::printf("ERROR: the sweep did not reach both outcomes\n");
    ++errors;
  }
  return errors;
}

const bool registered = register_tests({
    {"cancel_wake_timeout", test_cancel_wake_timeout},
    {"deny_late_silent_port", test_deny_late_silent_port},
    {"abort_late_silent_port", test_abort_late_silent_port},
    {"deny_answer_at_bound", test_deny_answer_at_bound},
});

}  // namespace

}  // namespace uvl
