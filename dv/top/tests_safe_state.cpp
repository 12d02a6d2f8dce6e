// The self-check's safe state after a START that the sequencer never follows
#include <cstdio>
#include <string>
#include <vector>

#include "tests.h"

namespace uvl {

namespace {

constexpr uint32_t kStatusOwnerApb = 1;
constexpr uint32_t kStatusRunActive = 1u << 2;
constexpr uint32_t kStatusIsolated = 1u << 3;
constexpr uint32_t kStatusError = 1u << 16;
constexpr uint32_t kStatusStartBlocked = 1u << 17;
constexpr uint32_t kStatusFlags = 3u | kStatusRunActive | kStatusIsolated | kStatusError |
                                  kStatusStartBlocked;
constexpr uint32_t kResultError = 1u << 4;
constexpr uint64_t kBound = 256;
constexpr uint64_t kHoldCycles = 4096;
constexpr int kResetCycles = 16;
constexpr int64_t kFirstSafeRead = 1;

// The sequencer's one-hot state register, held at SEQ_IDLE
const char kSeqStatePath[] = "top.uvl_top.u_seq.state_q";
constexpr int kSeqStates = 10;
constexpr uint32_t kSeqIdle = 1;

// The safe state's outputs at every edge from the rise of rh_req, and the
// first edge after START with the error pair at (1, 0)
class SafeWatch {
 public:
  explicit SafeWatch(Harness& h) : h_(h) {
    h_.cycle_watch = [this] { step(); };
  }
  ~SafeWatch() { h_.cycle_watch = nullptr; }

  void step() {
    bool error = h_.safe_err_p() && !h_.safe_err_n();
    if (error && !error_cycle) error_cycle = h_.cycle();
    if (h_.q_reqn() == 0 && !quiesce_cycle) quiesce_cycle = h_.cycle();
    if (h_.clamp_en() && !clamp_cycle) clamp_cycle = h_.cycle();
    if (!h_.rh_req_rise_count) return;
    if (!cycles) {
      pulse_a_ = h_.last_pulse_a_cycle;
      pulse_b_ = h_.last_pulse_b_cycle;
    }
    ++cycles;
    std::string missing;
    if (!h_.clamp_en()) missing += " clamp_en";
    if (h_.q_reqn() != 0) missing += " q_reqn";
    if (h_.scan_en()) missing += " scan_en";
    if (!h_.rh_req()) missing += " rh_req";
    if (!error) missing += " error_pair";
    if (h_.last_pulse_a_cycle != pulse_a_) missing += " part_clk_a";
    if (h_.last_pulse_b_cycle != pulse_b_) missing += " part_clk_b";
    if (!missing.empty() && !broken++) {
      first_broken = h_.cycle();
      first_missing = missing;
    }
  }

  void stop() { h_.cycle_watch = nullptr; }

  uint64_t error_cycle = 0;
  uint64_t quiesce_cycle = 0;
  uint64_t clamp_cycle = 0;
  uint64_t cycles = 0;
  int broken = 0;
  uint64_t first_broken = 0;
  std::string first_missing;

 private:
  Harness& h_;
  uint64_t pulse_a_ = 0;
  uint64_t pulse_b_ = 0;
};

struct StatusSample {
  uint64_t cycle;  // the access edge, after which the read was taken
  uint32_t status;
};

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

// The log, STATUS and the error pair in the safe state, before and after a
// LOG_CLEAR, which clears only the diagnostic part of the log there. APB
// owns the block from its configuration writes. Whether a state stuck at
// idle after START also leaves the sequencer's run report high, which is
// cause 20, depends on where the fault sits, so cause 20 may stand beside
// cause 14.
void expect_safe_log(Harness& h, const char* when) {
  Log log = read_log(h);
  std::printf("%s: RESULT 0x%02x CAUSE 0x%05x STATUS 0x%08x\n", when, log.result, log.cause,
              log.status);
  std::string where = std::string(" ") + when;
  expect_eq(h, ("RESULT" + where).c_str(), log.result, kResultBistFault | kResultError);
  expect_eq(h, ("CAUSE" + where).c_str(), log.cause & ~kCauseRunStatus, kCauseCountMismatch);
  expect_eq(h, ("STATUS flags" + where).c_str(), log.status & kStatusFlags,
            kStatusOwnerApb | kStatusRunActive | kStatusIsolated | kStatusError |
                kStatusStartBlocked);
  expect_error_pair(h, true);
}

// Outputs while rst_n is asserted and at the first edge after it
std::string reset_outputs(Harness& h) {
  std::string missing;
  if (h.clamp_en()) missing += " clamp_en";
  if (h.scan_en()) missing += " scan_en";
  if (h.rh_req()) missing += " rh_req";
  if (h.otp_req()) missing += " otp_req";
  if (h.q_reqn() != (1u << kNumQPorts) - 1) missing += " q_reqn";
  if (h.apb_pready()) missing += " apb_pready";
  if (h.safe_err_p() || !h.safe_err_n()) missing += " error_pair";
  return missing;
}

// One run of the stuck sequencer. Polling starts offset cycles after START,
// so that two runs read STATUS at every edge between them. Returns the
// access edges of the reads, counted from the rise of rh_req.
std::vector<int64_t> run_stuck_sequencer(Harness& h, RunSpec& spec, int offset) {
  std::vector<int64_t> read_at;
  if (!h.signal_exists(kSeqStatePath) || h.signal_width(kSeqStatePath) != kSeqStates) {
    h.error(std::string("test setup: ") + kSeqStatePath + " not found as a 10-bit register");
    return read_at;
  }
  h.strict_timing = false;
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);

  // The sequencer stays in idle through START and after it, as a stuck
  // state register would
  h.mark_upset();
  for (int bit = 0; bit < kSeqStates; ++bit)
    if (!h.hold_bit(kSeqStatePath, bit, kSeqIdle >> bit & 1))
      h.error("could not hold the sequencer's state");
  SafeWatch watch(h);
  h.begin_run();
  if (!h.write(kRegCtrl, kCtrlStart)) {
    h.error("START refused");
    return read_at;
  }
  const uint64_t start_cycle = h.cycle();
  h.ticks(offset);

  // STATUS back to back, two cycles a read, until the safe state has lasted
  // kHoldCycles
  std::vector<StatusSample> samples;
  while (!h.rh_req_rise_count || h.cycle() < h.rh_req_rise_cycle + kHoldCycles) {
    if (!h.rh_req_rise_count && h.cycle() > start_cycle + 8192) {
      h.error("no rh_req within 8192 cycles of START");
      return read_at;
    }
    ApbResult answer = h.apb(false, kRegStatus, 0);
    if (answer.slverr) h.error("STATUS read refused");
    samples.push_back(StatusSample{h.cycle(), answer.rdata});
  }
  const uint64_t rise = h.rh_req_rise_cycle;
  std::printf("START at cycle %llu, q_reqn low at %llu, clamp_en at %llu, error pair set at %llu, "
              "rh_req at %llu\n",
              (unsigned long long)start_cycle, (unsigned long long)watch.quiesce_cycle,
              (unsigned long long)watch.clamp_cycle, (unsigned long long)watch.error_cycle,
              (unsigned long long)rise);
  if (!watch.error_cycle || watch.error_cycle > rise) {
    h.error("error pair not set when rh_req rose");
  } else {
    // The error is set once the fault is logged, so the detection came no
    // later than that edge
    std::printf("error pair to rh_req: %llu cycles\n",
                (unsigned long long)(rise - watch.error_cycle));
    if (rise - watch.error_cycle > kBound) h.error("error pair to rh_req over 256 cycles");
  }

  // STATUS as it changes, and its flags once the self-check has decided, an
  // edge before rh_req rises. An access may be served in its setup phase,
  // from the values before that edge, so the read whose access edge is the
  // rise of rh_req can still show the values from before the decision, and
  // the bits are required from the next read on. RESULT, and with it
  // START_BLOCKED, has two more cycles.
  uint32_t last = ~0u;
  int wrong = 0;
  for (const StatusSample& sample : samples) {
    const int64_t from_rise = int64_t(sample.cycle) - int64_t(rise);
    read_at.push_back(from_rise);
    if (sample.status != last)
      std::printf("STATUS %s from the read at %lld cycles from rh_req\n",
                  hex(sample.status).c_str(), (long long)from_rise);
    last = sample.status;
    if (from_rise < kFirstSafeRead) continue;
    uint32_t expected = kStatusOwnerApb | kStatusRunActive | kStatusIsolated;
    uint32_t mask = 3u | kStatusRunActive | kStatusIsolated;
    if (from_rise >= kFirstSafeRead + 2) {
      expected |= kStatusError | kStatusStartBlocked;
      mask |= kStatusError | kStatusStartBlocked;
    }
    if ((sample.status & mask) != expected && !wrong++)
      h.error("STATUS " + hex(sample.status) + " in the safe state, " +
              std::to_string(from_rise) + " cycles from rh_req, expected " + hex(expected) +
              " in " + hex(mask));
  }
  if (wrong) h.error(std::to_string(wrong) + " STATUS reads wrong in the safe state");

  // The log, then START and LOG_CLEAR, which change nothing that is seen
  expect_safe_log(h, "in the safe state");
  if (!h.apb(true, kRegCtrl, kCtrlStart).slverr) h.error("START accepted in the safe state");
  if (h.apb(true, kRegCtrl, kCtrlLogClear).slverr) h.error("LOG_CLEAR refused in the safe state");
  h.ticks(256);
  expect_safe_log(h, "after LOG_CLEAR");
  if (!h.apb(true, kRegCtrl, kCtrlStart).slverr) h.error("START accepted after LOG_CLEAR");

  // The run counts as active for requests only until RESULT has left
  // running, so a configuration write and RELEASE are accepted
  if (!h.write(kRegMode, mode_register(spec.cfg)))
    h.error("configuration write refused in the safe state");
  if (!h.write(kRegCtrl, kCtrlRelease)) h.error("RELEASE refused in the safe state");
  uint32_t status = h.read(kRegStatus);
  std::printf("after RELEASE: STATUS 0x%08x\n", status);
  expect_eq(h, "STATUS flags after RELEASE", status & kStatusFlags,
            kStatusRunActive | kStatusIsolated | kStatusError | kStatusStartBlocked);
  h.ticks(64);

  watch.stop();
  std::printf("safe state held %llu cycles\n", (unsigned long long)watch.cycles);
  if (watch.broken)
    h.error("safe state left in " + std::to_string(watch.broken) + " cycles, first at cycle " +
            std::to_string(watch.first_broken) + " (" + watch.first_missing + " )");

  // rst_n with the partition reset beside it. The stuck register stays, and
  // its value is the reset state.
  h.set_rst_n(false);
  std::string missing = reset_outputs(h);
  for (int n = 0; n < kResetCycles && missing.empty(); ++n) {
    h.tick();
    missing = reset_outputs(h);
  }
  h.set_rst_n(true);
  h.tick();
  if (missing.empty()) missing = reset_outputs(h);
  if (!missing.empty()) h.error("not at the reset values during rst_n:" + missing);
  if (h.resetctl.ack || h.resetctl.partition_reset)
    h.error("the reset controller still holds the partition reset after rst_n");
  h.ticks(8);
  for (int round = 0; round < 2; ++round) {
    Log log = read_log(h);
    std::printf("after rst_n: RESULT 0x%02x CAUSE 0x%05x STATUS 0x%08x\n", log.result, log.cause,
                log.status);
    expect_eq(h, "RESULT after rst_n", log.result, 0);
    expect_eq(h, "CAUSE after rst_n", log.cause, 0);
    expect_eq(h, "STATUS after rst_n", log.status, 0);
    expect_error_pair(h, false);
    expect_idle_outputs(h);
    h.ticks(512);
  }

  // Without the fault the same run passes
  h.release_bits();
  std::printf("--- the same run without the fault\n");
  run_and_check(h, spec, false);
  return read_at;
}

// A START accepted while the sequencer's state register is stuck at idle.
// The guard finds the run missing and takes the safe state by itself, and
// STATUS.RUN_ACTIVE and STATUS.ISOLATED must read 1 from the edge before
// rh_req rises until rst_n. Two runs read STATUS on alternate edges, so
// the first read that must show both bits is made.
int test_safe_state_status(const TestContext& t) {
  int errors = 0;
  bool first_read = false;
  for (int offset = 0; offset < 2; ++offset) {
    std::printf("--- reads from %d cycles after START\n", offset);
    std::mt19937_64 rng(t.seed);
    RunSpec spec = basic_spec(16, 2, 4, t.seed);
    make_records(spec, rng);
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    for (int64_t at : run_stuck_sequencer(h, spec, offset)) {
      first_read = first_read || at == kFirstSafeRead;
    }
    errors += h.errors();
  }
  if (!first_read) {
    std::printf("ERROR: test setup: no STATUS read at the edge after the rise of rh_req\n");
    ++errors;
  }
  return errors;
}

const bool registered = register_tests({{"safe_state_status", test_safe_state_status}});

}  // namespace

}  // namespace uvl
