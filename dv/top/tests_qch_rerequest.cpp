// START while an earlier handshake has left a port outside Q_RUN
#include <cstdio>
#include <string>

#include "tests.h"

namespace uvl {

namespace {

// The block sees the ports and the START command through synchronizers and a
// command pipeline, so an event this many cycles or more from the WDOG_QCH
// bound is decided and one nearer is not
constexpr int kSlack = 8;
// Allowed from the last port's return to Q_RUN to the fall of q_reqn
constexpr uint64_t kRequestDelay = 16;
constexpr int kSlowPort = kNumQPorts - 1;
constexpr uint32_t kFirstWdogQch = 60;
constexpr uint32_t kDenyWdogQch = 100;

enum class Answer { kWake, kDeny };

struct Case {
  Answer answer = Answer::kWake;
  int return_latency = 300;  // q_reqn rise to the slow port's return to Q_RUN
  uint32_t wdog_qch = kFirstWdogQch;  // WDOG_QCH of the second run
  int start_at = -1;  // START this many cycles after the first run's q_reqn rise, -1 at once
  int abort_after = -1;  // ABORT this many cycles after START, -1 for none
};

// Events of the second run from its START
class WaitWatch {
 public:
  explicit WaitWatch(Harness& h) : h_(h) { h_.cycle_watch = [this] { step(); }; }
  ~WaitWatch() { h_.cycle_watch = nullptr; }

  void step() {
    if (!return_cycle && h_.qport[kSlowPort].in_run()) return_cycle = h_.cycle();
    if (!request_cycle && h_.q_reqn() == 0) request_cycle = h_.cycle();
    if (!clamp_cycle && h_.clamp_en()) clamp_cycle = h_.cycle();
    if (!error_cycle && h_.safe_err_p() && !h_.safe_err_n()) error_cycle = h_.cycle();
    scan_en_seen = scan_en_seen || h_.scan_en();
  }

  uint64_t return_cycle = 0;
  uint64_t request_cycle = 0;
  uint64_t clamp_cycle = 0;
  uint64_t error_cycle = 0;
  bool scan_en_seen = false;

 private:
  Harness& h_;
};

// The first run leaves the slow port out of Q_RUN: after an accept it is
// slow to raise QACCEPTn (the wake-up times out, cause 4), or after a deny it
// is slow to drop QDENY (the cancel's wait times out, causes 2 and 4)
bool first_run(Harness& h, const RunSpec& spec, const Case& test) {
  QPortModel& slow = h.qport[kSlowPort];
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  if (test.answer == Answer::kDeny) {
    slow.mode = QMode::DENY;
    slow.latency = 7;
    slow.wake_latency = test.return_latency;
  }
  start(h);
  if (test.answer == Answer::kWake) {
    if (!h.wait_for([&] { return h.shifts_this_run > 0; }, 2000, "first shift")) return false;
    slow.wake_latency = test.return_latency;
  }
  if (!h.wait_run_end(5000)) return false;

  Log log = read_log(h);
  std::printf("first run ended at cycle %llu, %llu cycles after its q_reqn rise\n",
              (unsigned long long)h.cycle(), (unsigned long long)(h.cycle() - h.wake_cycle));
  if (test.answer == Answer::kWake) {
    RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
    expect_eq(h, "first run RESULT", result_code(log.result), kResultBistFault);
    expect_eq(h, "first run CAUSE", log.cause, kCauseQchTimeout);
    expect_eq(h, "first run class of interval 0", class_code(log.class_lo, 0),
              uint32_t(p.interval_class[0]));
    expect_eq(h, "first run rh_req rises", h.rh_req_rise_count, 1);
  } else {
    expect_eq(h, "first run RESULT", result_code(log.result), kResultAborted);
    expect_eq(h, "first run CAUSE", log.cause, kCauseDeny | kCauseQchTimeout);
    expect_eq(h, "first run clamp_en rises", h.clamp_rise_count, 0);
  }
  expect_idle_outputs(h);
  bool out_of_run = test.answer == Answer::kWake ? !slow.acceptn : slow.deny;
  if (!out_of_run || !slow.seen_reqn || slow.countdown <= 0) {
    h.error("test setup: the slow port is back in Q_RUN at the end of the first run");
    return false;
  }
  return h.errors() == 0;
}

int run_rerequest(const TestContext& t, const Case& test) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(4, 1, 2, t.seed);
  spec.wdog_qch = test.answer == Answer::kWake ? kFirstWdogQch : kDenyWdogQch;
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.cycle_limit = 40000;
  if (!first_run(h, spec, test)) return h.errors() ? h.errors() : 1;

  // The second run, with the slow port still out of Q_RUN
  QPortModel& slow = h.qport[kSlowPort];
  slow.mode = QMode::ACCEPT;
  slow.latency = 3;
  slow.wake_latency = -1;
  if (test.wdog_qch != spec.wdog_qch) {
    if (!h.write(kRegWdogQch, test.wdog_qch)) h.error("WDOG_QCH write refused between runs");
    spec.wdog_qch = test.wdog_qch;
  }
  if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
  expect_error_pair(h, false);
  if (test.start_at >= 0) {
    // The START access takes two edges
    uint64_t due = h.wake_cycle + uint64_t(test.start_at) - 2;
    if (h.cycle() > due) h.error("test setup: the first run ended after the START was due");
    while (h.cycle() < due) h.tick();
  }
  const uint64_t quiesces = h.quiesce_count;
  WaitWatch watch(h);
  start(h);
  const uint64_t start_cycle = h.cycle();
  const int last_return = slow.in_run() ? 0 : slow.countdown;
  int abort_at = -1;
  if (test.abort_after >= 0) {
    h.ticks(test.abort_after - 2);
    if (!h.write(kRegCtrl, kCtrlAbort)) h.error("ABORT refused");
    abort_at = int(h.cycle() - start_cycle);
  }
  StartWaitPrediction expected =
      predict_start_wait(int(test.wdog_qch), last_return, abort_at, kSlack);
  std::printf("START at cycle %llu, %llu cycles after the first run's q_reqn rise, port %d back "
              "in Q_RUN %d cycles later, WDOG_QCH %u, ABORT at %d\n",
              (unsigned long long)start_cycle, (unsigned long long)(start_cycle - h.wake_cycle),
              kSlowPort, last_return, test.wdog_qch, abort_at);
  if (expected.end == StartWaitEnd::kUndecided) {
    h.error("test setup: the port's return or the ABORT is within the slack of the bound");
    return h.errors();
  }

  if (expected.end == StartWaitEnd::kRequest) {
    h.wait_run_end(20000);
    h.ticks(16);
    std::printf("port %d back in Q_RUN at %llu, q_reqn low at %llu, clamp_en at %llu\n",
                kSlowPort, (unsigned long long)watch.return_cycle,
                (unsigned long long)watch.request_cycle, (unsigned long long)watch.clamp_cycle);
    if (!watch.request_cycle) h.error("q_reqn never fell after START");
    if (watch.request_cycle && watch.request_cycle <= watch.return_cycle)
      h.error("q_reqn fell before the slow port was back in Q_RUN");
    if (watch.request_cycle > watch.return_cycle + kRequestDelay)
      h.error("q_reqn fell more than 16 cycles after the slow port was back in Q_RUN");
    if (!watch.clamp_cycle || watch.clamp_cycle <= watch.request_cycle)
      h.error("clamp_en did not follow the new request");
    expect_eq(h, "quiesce requests of the second run", h.quiesce_count - quiesces, 1);
    RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
    expect_prediction(h, read_log(h), p);
    expect_eq(h, "model result of the second run", p.result, kResultPass);
    expect_idle_outputs(h);
    if (!h.handoff_done) h.error("reset handoff of the second run did not complete");
  } else {
    h.wait_run_end(uint64_t(test.wdog_qch) + 2000);
    h.ticks(16);
    Log log = read_log(h);
    std::printf("second run ended: RESULT 0x%02x CAUSE 0x%06x, error pair set at %llu (%lld after "
                "START)\n",
                log.result, log.cause, (unsigned long long)watch.error_cycle,
                (long long)(watch.error_cycle - start_cycle));
    expect_eq(h, "RESULT", result_code(log.result), uint32_t(expected.result));
    expect_eq(h, "CAUSE", log.cause, expected.cause);
    expect_error_pair(h, true);
    long long end = watch.error_cycle ? (long long)(watch.error_cycle - start_cycle) : -1;
    long long bound = (long long)test.wdog_qch;
    if (end < 0) h.error("the error pair was never set");
    if (expected.end == StartWaitEnd::kTimeout && end >= 0 &&
        (end < bound - kSlack || end > bound + kSlack))
      h.error("the wait did not end within 8 cycles of WDOG_QCH after START");
    if (expected.end == StartWaitEnd::kAbort && end > bound + kSlack)
      h.error("the wait did not end within WDOG_QCH after START");

    // Nothing may request, clamp or hand over, also once the port is back
    if (!h.wait_for([&] { return slow.in_run(); }, uint64_t(test.return_latency) + 16,
                    "slow port back in Q_RUN"))
      return h.errors();
    expect_functional_after(h);
    expect_eq(h, "q_reqn falls after START", h.quiesce_count - quiesces, 0);
    if (watch.request_cycle) h.error("q_reqn fell after START");
    expect_eq(h, "clamp_en rises", h.clamp_rise_count, 0);
    expect_eq(h, "rh_req rises", h.rh_req_rise_count, 0);
    if (watch.scan_en_seen) h.error("scan_en rose after START");
    expect_eq(h, "shift pulses", h.shifts_this_run, 0);
    h.cycle_watch = nullptr;
    expect_next_run(h, spec);
  }
  for (int port = 0; port < kNumQPorts; ++port)
    expect_eq(h, ("requests outside Q_RUN on port " + std::to_string(port)).c_str(),
              h.qport[port].requests_outside_run, 0);
  return h.errors();
}

// The reported case: START at once, WDOG_QCH raised so that the port comes
// back within the bound
int test_qch_rerequest_wake(const TestContext& t) {
  Case test;
  test.wdog_qch = 256;
  return run_rerequest(t, test);
}

// WDOG_QCH 60 in both runs, the port back 44 cycles after START
int test_qch_rerequest_wake_near(const TestContext& t) {
  Case test;
  test.start_at = test.return_latency - 44;
  return run_rerequest(t, test);
}

// WDOG_QCH 60, the port back about 480 cycles after START
int test_qch_rerequest_wake_timeout(const TestContext& t) {
  Case test;
  test.return_latency = 600;
  return run_rerequest(t, test);
}

// WDOG_QCH 60, the port back 76 cycles after START
int test_qch_rerequest_wake_late(const TestContext& t) {
  Case test;
  test.start_at = test.return_latency - 76;
  return run_rerequest(t, test);
}

// The cancel's port drops QDENY 400 cycles after the q_reqn rise, within
// the second run's WDOG_QCH of 512
int test_qch_rerequest_deny(const TestContext& t) {
  Case test;
  test.answer = Answer::kDeny;
  test.return_latency = 400;
  test.wdog_qch = 512;
  return run_rerequest(t, test);
}

// The same with WDOG_QCH 100 in both runs, so the port is still in
// Q_CONTINUE at the bound
int test_qch_rerequest_deny_late(const TestContext& t) {
  Case test;
  test.answer = Answer::kDeny;
  test.return_latency = 400;
  test.wdog_qch = kDenyWdogQch;
  return run_rerequest(t, test);
}

// ABORT 30 cycles into the wait, with the bound at 200 and the port back
// about 480 cycles after START
int test_qch_rerequest_abort(const TestContext& t) {
  Case test;
  test.return_latency = 600;
  test.wdog_qch = 200;
  test.abort_after = 30;
  return run_rerequest(t, test);
}

const bool registered = register_tests({
    {"qch_rerequest_wake", test_qch_rerequest_wake},
    {"qch_rerequest_wake_near", test_qch_rerequest_wake_near},
    {"qch_rerequest_wake_timeout", test_qch_rerequest_wake_timeout},
    {"qch_rerequest_wake_late", test_qch_rerequest_wake_late},
    {"qch_rerequest_deny", test_qch_rerequest_deny},
    {"qch_rerequest_deny_late", test_qch_rerequest_deny_late},
    {"qch_rerequest_abort", test_qch_rerequest_abort},
});

}  // namespace

}  // namespace uvl
