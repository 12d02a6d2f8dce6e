// Runs that start while a port or an OTP read is still busy from the run before
#include <cstdio>

#include "tests.h"

namespace uvl {

namespace {

// Watches q_reqn from arm(): the cycle of its first fall, the first cycle with
// every port back in run (QACCEPTn high, QDENY low), and whether any port was
// out of run in the cycle before the fall
class RequestWatch {
 public:
  explicit RequestWatch(Harness& h) : h_(h) { h_.cycle_watch = [this] { step(); }; }
  ~RequestWatch() { h_.cycle_watch = nullptr; }

  void arm() {
    fall_cycle = 0;
    ready_cycle = ports_ready() ? h_.cycle() : 0;
    fell_out_of_run = false;
    prev_reqn_ = h_.q_reqn();
    prev_ready_ = ports_ready();
  }

  uint64_t fall_cycle = 0;
  uint64_t ready_cycle = 0;
  bool fell_out_of_run = false;

 private:
  bool ports_ready() const {
    for (const QPortModel& q : h_.qport)
      if (!q.acceptn || q.deny) return false;
    return true;
  }

  void step() {
    uint8_t reqn = h_.q_reqn();
    bool ready = ports_ready();
    if (!fall_cycle && reqn == 0 && prev_reqn_ != 0) {
      fall_cycle = h_.cycle();
      if (!prev_ready_) fell_out_of_run = true;
    }
    if (ready && !ready_cycle) ready_cycle = h_.cycle();
    prev_reqn_ = reqn;
    prev_ready_ = ready;
  }

  Harness& h_;
  uint8_t prev_reqn_ = 0;
  bool prev_ready_ = true;
};

// A clean run after LOG_CLEAR, with every port in run, requests at once
void expect_clean_run(Harness& h, RunSpec& spec, RequestWatch& watch, const char* what) {
  if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
  watch.arm();
  RunPrediction p = run_and_check(h, spec, false, 50000);
  expect_eq(h, "model result", p.result, kResultPass);
  if (watch.fall_cycle)
    std::printf("%s: q_reqn falls %llu cycles after the START write begins\n", what,
                (unsigned long long)(watch.fall_cycle - h.start_cycle));
  if (watch.fell_out_of_run) h.error("q_reqn fell with a port out of run");
}

// Once the run has shifted, the last port is made slow to wake, so the exit's
// wake-up times out (cause 4) and leaves it in Q_EXIT. The next run starts
// with that port holding QACCEPTn low beyond WDOG_QCH: it must end as a BIST
// fault with cause 4 and no q_reqn fall, clamp or handoff. Once the port is
// back in run, a run requests and passes.
int test_qch_ready_timeout(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(4, 1, 2, t.seed);
  spec.wdog_qch = 60;
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  RequestWatch watch(h);
  watch.arm();
  start(h);
  QPortModel& slow = h.qport[kNumQPorts - 1];
  if (!h.wait_for([&] { return h.shifts_this_run > 0; }, 20000, "first shift")) return h.errors();
  slow.latency = 400;
  expect_stopped_run(h, StopExpect{kResultBistFault, kCauseQchTimeout});
  slow.latency = 3;
  if (slow.acceptn) h.error("test setup: the slow port is back in run before the next START");

  uint64_t requests = h.quiesce_count;
  if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
  watch.arm();
  start(h);
  StopExpect stop{kResultBistFault, kCauseQchTimeout};
  stop.rh_req_rises = 0;
  stop.shifted = false;
  Log log = expect_stopped_run(h, stop);
  expect_eq(h, "q_reqn falls in the run that met the port", h.quiesce_count - requests, 0);
  expect_eq(h, "STATUS.RUN_ACTIVE after the run", (log.status >> 2) & 1, 0);
  expect_eq(h, "STATUS.ISOLATED after the run", (log.status >> 3) & 1, 0);
  expect_eq(h, "STATUS.ERROR after the run", (log.status >> 16) & 1, 1);
  if (slow.acceptn) h.error("test setup: the slow port came back before the wait bound");

  if (!h.wait_for([&] { return slow.acceptn; }, 1000, "slow port back in run")) return h.errors();
  expect_clean_run(h, spec, watch, "run after the port returned");
  return h.errors();
}

// A port denies, and drops QDENY only 400 cycles after q_reqn rises, so the
// cancel's wait runs out with the port still in Q_CONTINUE. The next run
// waits for it, lowers q_reqn three cycles after the port is back in run, and
// passes.
int test_qdeny_ready_wait(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(4, 1, 2, t.seed);
  spec.wdog_qch = 200;
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  QPortModel& slow = h.qport[kNumQPorts - 1];
  slow.mode = QMode::DENY;
  slow.latency = 7;
  h.power_on_reset();
  configure(h, spec);
  RequestWatch watch(h);
  watch.arm();
  start(h);
  if (!h.wait_for([&] { return slow.deny; }, 2000, "QDENY")) return h.errors();
  slow.latency = 400;
  StopExpect stop{kResultAborted, kCauseDeny | kCauseQchTimeout};
  stop.rh_req_rises = 0;
  stop.shifted = false;
  expect_stopped_run(h, stop);
  slow.latency = 3;
  slow.mode = QMode::ACCEPT;
  if (!slow.deny) h.error("test setup: the port dropped QDENY before the next START");

  if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
  watch.arm();
  RunPrediction p = run_and_check(h, spec, false, 50000);
  expect_eq(h, "model result", p.result, kResultPass);
  if (watch.fell_out_of_run) h.error("q_reqn fell with a port out of run");
  if (!watch.fall_cycle || !watch.ready_cycle || watch.fall_cycle < watch.ready_cycle) {
    h.error("q_reqn did not wait for the port");
  } else {
    std::printf("q_reqn falls %llu cycles after the port is back in run, %llu after START\n",
                (unsigned long long)(watch.fall_cycle - watch.ready_cycle),
                (unsigned long long)(watch.fall_cycle - h.start_cycle));
    if (watch.fall_cycle - watch.ready_cycle > 4) h.error("q_reqn fell late after the port");
  }
  return h.errors();
}

// The OTP never answers one read (the header, or record 0 word 2). The run
// times out with cause 5 after WDOG_OTP. The read stays outstanding at the
// port, so every later run waits for it and ends with cause 5 WDOG_OTP after
// its own START, without a read of its own, until rst_n. A run after rst_n
// passes.
int test_otp_carried_timeout(const TestContext& t) {
  int errors = 0;
  const uint32_t silent_words[] = {0, kRecordBase + 2};
  for (uint32_t silent_word : silent_words) {
    std::mt19937_64 rng(t.seed);
    RunSpec spec = basic_spec(4, 1, 2, t.seed);
    spec.wdog_otp = 100;
    make_records(spec, rng);
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    std::printf("--- OTP word %u never answered\n", silent_word);
    load_image(h, spec);
    h.otp.silent.insert(silent_word);
    h.power_on_reset();
    configure(h, spec);
    start(h);
    expect_stopped_run(h, StopExpect{kResultBistFault, kCauseOtpTimeout, ~0u, 1, false});
    h.otp.silent.clear();

    for (uint32_t limit : {1024u, 300u}) {
      spec.wdog_otp = limit;
      if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
      configure(h, spec);
      int reads = h.otp.reads;
      start(h);
      expect_stopped_run(h, StopExpect{kResultBistFault, kCauseOtpTimeout, ~0u, 1, false});
      expect_eq(h, "OTP reads in the run", uint64_t(h.otp.reads - reads), 0);
      long long cycles = (long long)(h.rh_req_rise_cycle - h.start_cycle);
      std::printf("WDOG_OTP %u: rh_req %lld cycles after the START write begins\n", limit, cycles);
      if (cycles < (long long)limit || cycles > (long long)limit + 256)
        h.error("OTP timeout of the read of the run before not within WDOG_OTP of START");
    }

    RunPrediction p = run_and_check(h, spec, true, 50000);
    expect_eq(h, "model result after rst_n", p.result, kResultPass);
    errors += h.errors();
  }
  return errors;
}

const bool registered = register_tests({
    {"qch_ready_timeout", test_qch_ready_timeout},
    {"qdeny_ready_wait", test_qdeny_ready_wait},
    {"otp_carried_timeout", test_otp_carried_timeout},
});

}  // namespace

}  // namespace uvl
