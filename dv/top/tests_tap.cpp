// Top-level tests of the TAP and of ownership between APB and the TAP
#include <signal.h>
#include <sys/wait.h>
#include <unistd.h>

#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <functional>
#include <map>
#include <set>
#include <sstream>
#include <string>

#include "harness.h"
#include "tap.h"

namespace uvl {

namespace {

struct TestContext {
  int argc;
  char** argv;
  uint64_t seed;
};

constexpr uint32_t kRunReset = 0x00C8FF0F;
constexpr uint32_t kUnmapped = 0x034;
constexpr int kAllPortsAwake = (1 << kNumQPorts) - 1;

struct TapSpec {
  RunConfig cfg;
  PartitionConfig part;
  std::vector<IntervalRecord> records;
};

void expect_eq(Harness& h, const std::string& what, uint64_t seen, uint64_t expected) {
  if (seen != expected) {
    char text[300];
    std::snprintf(text, sizeof text, "%s: expected 0x%llx, seen 0x%llx", what.c_str(),
                  (unsigned long long)expected, (unsigned long long)seen);
    h.error(text);
  }
}

uint32_t run_register(const RunConfig& cfg) {
  return uint32_t(cfg.interval_last) | uint32_t(cfg.pattern_last) << 8 |
         uint32_t(cfg.shift_len) << 16;
}

uint32_t mode_register(const RunConfig& cfg) {
  return uint32_t(cfg.mode) | uint32_t(cfg.stop_on_fail) << 2 | uint32_t(cfg.retry_limit) << 4;
}

uint32_t capture_register(const CaptureCfg& cap) {
  return uint32_t(cap.pulses_a - 1) | uint32_t(cap.pulses_b - 1) << 2 | uint32_t(cap.b_first) << 4 |
         uint32_t(cap.stagger) << 5;
}

// A BIST run with random records and signatures from the model
TapSpec make_spec(int length, int intervals, int patterns, uint64_t seed) {
  std::mt19937_64 rng(seed);
  TapSpec spec;
  spec.cfg.shift_len = length;
  spec.cfg.interval_last = intervals - 1;
  spec.cfg.pattern_last = patterns - 1;
  spec.cfg.x_seed = seed;
  spec.part.length = length;
  spec.part.logic_seed = seed * 977 + 3;
  spec.records.resize(intervals);
  for (int i = 0; i < intervals; ++i) {
    IntervalRecord& record = spec.records[i];
    record.index = i;
    record.cap.pulses_a = 1 + int(rng() % 4);
    record.cap.pulses_b = 1 + int(rng() % 4);
    record.cap.b_first = rng() & 1;
    record.cap.stagger = int(rng() % 7);
    record.seed = rng() | 1;
  }
  std::vector<Bits512> x = x_masks(spec.cfg, spec.records, spec.part);
  for (int i = 0; i < intervals; ++i) {
    spec.records[i].mask = x[i];
    for (int n = 0; n < 4; ++n) set_bit(spec.records[i].mask, int(rng() % kNumChains), true);
  }
  good_signatures(spec.cfg, spec.records, spec.part);
  return spec;
}

void load_image(Harness& h, const TapSpec& spec) {
  h.otp.image = build_image(spec.records, int(spec.records.size()));
  h.otp.records = int(spec.records.size());
  h.allowed_captures.clear();
  for (auto& record : spec.records) h.allowed_captures.push_back(record.cap);
}

// Sixteen records for a run that starts with the reset configuration and is
// aborted, so the header check passes and no signature is needed
void load_default_image(Harness& h, uint64_t seed) {
  std::vector<IntervalRecord> records(kMaxIntervals);
  for (int i = 0; i < kMaxIntervals; ++i) {
    records[i].index = i;
    records[i].seed = (seed + 1) * 0x9E3779B97F4A7C15ull + uint64_t(i) * 2 + 1;
  }
  h.otp.image = build_image(records, kMaxIntervals);
  h.otp.records = kMaxIntervals;
  h.allowed_captures.clear();
  for (auto& record : records) h.allowed_captures.push_back(record.cap);
}

std::vector<std::pair<uint32_t, uint32_t>> config_writes(const TapSpec& spec) {
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  writes.push_back({kRegMode, mode_register(spec.cfg)});
  writes.push_back({kRegRun, run_register(spec.cfg)});
  if (spec.cfg.mode) writes.push_back({kRegCapture, capture_register(spec.cfg.mfg_capture)});
  return writes;
}

void tap_configure(Harness& h, Jtag& jtag, const TapSpec& spec) {
  for (auto& [addr, value] : config_writes(spec))
    if (!jtag.write(addr, value)) h.error("TAP write of " + std::to_string(addr) + " refused");
}

// RESULT and STATUS polled over the TAP until the run has ended
bool tap_wait_run_end(Harness& h, Jtag& jtag, uint64_t max_cycles) {
  uint64_t deadline = h.cycle() + max_cycles;
  while (h.cycle() < deadline) {
    uint32_t result = result_code(jtag.read(kRegResult));
    uint32_t status = jtag.read(kRegStatus);
    bool released = !h.clamp_en() && !h.rh_req() && h.q_reqn() == kAllPortsAwake;
    if ((status & kStatusRunActive) && result != kResultRunning && released)
      h.error("RESULT reads " + std::to_string(result) +
              " while STATUS.RUN_ACTIVE is set and the partition is released");
    if (result != kResultRunning && !(status & kStatusRunActive)) return true;
    jtag.idle(16);
  }
  h.error("watchdog: run did not end within " + std::to_string(max_cycles) + " cycles");
  return false;
}

struct Log {
  uint32_t result, cause, class_lo, class_hi, retries, sig_lo, sig_hi, status;
};

Log tap_read_log(Jtag& jtag) {
  Log log;
  log.result = jtag.read(kRegResult);
  log.cause = jtag.read(kRegCause);
  log.class_lo = jtag.read(kRegClassLo);
  log.class_hi = jtag.read(kRegClassHi);
  log.retries = jtag.read(kRegRetries);
  log.sig_lo = jtag.read(kRegSigLo);
  log.sig_hi = jtag.read(kRegSigHi);
  log.status = jtag.read(kRegStatus);
  return log;
}

void expect_error_pair(Harness& h, bool error) {
  expect_eq(h, "safe_err_p", h.safe_err_p(), error);
  expect_eq(h, "safe_err_n", h.safe_err_n(), !error);
}

void expect_prediction(Harness& h, const Log& log, const RunPrediction& p) {
  bool error = p.result != kResultPass && p.result != kResultComplete;
  expect_eq(h, "RESULT", result_code(log.result), uint32_t(p.result));
  expect_eq(h, "RESULT.ERROR", (log.result >> 4) & 1, error);
  expect_eq(h, "CAUSE", log.cause, p.cause);
  expect_eq(h, "CLASS_LO", log.class_lo, p.class_lo);
  expect_eq(h, "CLASS_HI", log.class_hi, p.class_hi);
  expect_eq(h, "RETRIES", log.retries, p.retries_reg);
  expect_eq(h, "SIG_LO", log.sig_lo, uint32_t(p.last_signature));
  expect_eq(h, "SIG_HI", log.sig_hi, uint32_t(p.last_signature >> 32));
  expect_eq(h, "STATUS.ERROR", (log.status >> 16) & 1, error);
  expect_error_pair(h, error);
  if (p.x_reached_misr) h.error("test setup lets an X reach the MISR");
}

void expect_idle_outputs(Harness& h) {
  expect_eq(h, "clamp_en after the run", h.clamp_en(), 0);
  expect_eq(h, "scan_en after the run", h.scan_en(), 0);
  expect_eq(h, "rh_req after the run", h.rh_req(), 0);
  expect_eq(h, "q_reqn after the run", h.q_reqn(), kAllPortsAwake);
}

// A run configured, started and read back over the TAP alone
void tap_run_and_check(Harness& h, Jtag& jtag, const TapSpec& spec) {
  tap_configure(h, jtag, spec);
  expect_eq(h, "STATUS.OWNER after the TAP configured", jtag.read(kRegStatus) & 3, 2);
  h.begin_run();
  if (jtag.access(true, kRegCtrl, kCtrlStart).error) h.error("TAP START refused");
  tap_wait_run_end(h, jtag, 3000000);
  Log log = tap_read_log(jtag);
  RunPrediction p = predict(spec.cfg, spec.records, spec.part);
  expect_prediction(h, log, p);
  expect_idle_outputs(h);
  if (!h.handoff_done && h.rh_req_rise_count) h.error("reset handoff did not complete");
}

uint32_t apb_owner(Harness& h) { return h.read(kRegStatus) & 3; }

// Ticks until every q_reqn has fallen, returning the clk edge or 0
uint64_t wait_quiesce(Harness& h, int max_cycles) {
  for (int n = 0; n < max_cycles; ++n) {
    if (h.q_reqn() == 0) return h.cycle();
    h.tick();
  }
  return h.q_reqn() == 0 ? h.cycle() : 0;
}

// q_reqn stays high for a while, so no run started
void expect_no_run(Harness& h, int cycles, const std::string& what) {
  for (int n = 0; n < cycles; ++n) {
    h.tick();
    if (h.q_reqn() != kAllPortsAwake || h.clamp_en()) {
      h.error(what + ": a run started (q_reqn fell) at cycle " + std::to_string(h.cycle()));
      return;
    }
  }
}

// Answer of the access in flight, collected with read-of-ID scans
TapCapture collect_answer(Harness& h, Jtag& jtag, int idle_cycles = 2) {
  for (int poll = 0; poll < 200; ++poll) {
    jtag.idle(idle_cycles);
    TapCapture capture = jtag.scan_command(kNoopCommand);
    if (!capture.busy) return capture;
  }
  h.error("REG_ACCESS stayed BUSY");
  return TapCapture{};
}

// DR scan up to Exit1-DR, so the caller chooses the Update-DR moment
void queue_to_exit1(Jtag& jtag, uint64_t command) {
  jtag.clock(true, false);
  jtag.clock(false, false);
  jtag.clock(false, false);
  for (int n = 0; n < kRegAccessLength; ++n)
    jtag.clock(n == kRegAccessLength - 1, (command >> n) & 1, true);
}

// Abort by APB and wait for the end
void abort_and_wait(Harness& h) {
  if (!h.write(kRegCtrl, kCtrlAbort)) h.error("APB ABORT refused");
  h.wait_run_end(200000);
}

// Tests

int test_tap_idcode_bypass(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  Harness h(t.argc, t.argv, t.seed, PartitionConfig{8});
  Jtag jtag(h);
  h.power_on_reset();
  auto random_bits = [&](int count) {
    std::vector<bool> bits(count);
    for (auto&& bit : bits) bit = rng() & 1;
    return bits;
  };
  auto expect_idcode = [&](const char* after) {
    std::vector<bool> in = random_bits(64);
    std::vector<bool> out = jtag.scan_dr(in);
    uint32_t id = 0, through = 0, sent = 0;
    for (int n = 0; n < 32; ++n) {
      id |= uint32_t(out[n]) << n;
      through |= uint32_t(out[32 + n]) << n;
      sent |= uint32_t(in[n]) << n;
    }
    expect_eq(h, std::string("IDCODE after ") + after, id, kIdcode);
    expect_eq(h, std::string("IDCODE register passes tdi through, after ") + after, through, sent);
  };

  // IDCODE after trst_n
  jtag.idle(1);
  expect_idcode("trst_n");

  // Capture-IR and the one-bit BYPASS for every code but IDCODE and REG_ACCESS
  for (uint32_t code = 0; code < 32; ++code) {
    if (code == kIrIdcode || code == kIrRegAccess) continue;
    expect_eq(h, "Capture-IR before code " + std::to_string(code), jtag.scan_ir(code), kIrCapture);
    std::vector<bool> in = random_bits(24);
    std::vector<bool> out = jtag.scan_dr(in);
    if (out[0]) h.error("BYPASS captured 1 with code " + std::to_string(code));
    for (size_t n = 1; n < in.size(); ++n)
      if (out[n] != in[n - 1]) {
        h.error("BYPASS is not a one-bit delay with code " + std::to_string(code));
        break;
      }
  }
  expect_eq(h, "Capture-IR before IDCODE", jtag.scan_ir(kIrIdcode), kIrCapture);
  expect_idcode("loading IDCODE");

  // REG_ACCESS is 45 bits and captures 0 after trst_n; the last 45 bits shifted
  // in are a read of ID
  expect_eq(h, "Capture-IR before REG_ACCESS", jtag.scan_ir(kIrRegAccess), kIrCapture);
  std::vector<bool> in = random_bits(16);
  in.resize(16 + kRegAccessLength, false);
  std::vector<bool> out = jtag.scan_dr(in);
  for (int n = 0; n < kRegAccessLength; ++n)
    if (out[n]) {
      h.error("REG_ACCESS capture after trst_n not 0 at bit " + std::to_string(n));
      break;
    }
  for (int n = 0; n < 16; ++n)
    if (out[kRegAccessLength + n] != in[n]) {
      h.error("REG_ACCESS is not 45 bits between tdi and tdo");
      break;
    }
  TapCapture answer = collect_answer(h, jtag);
  expect_eq(h, "REG_ACCESS read of ID", answer.rdata, kIdValue);
  expect_eq(h, "REG_ACCESS read of ID, ERROR", answer.error, 0);

  // Five TMS-high edges from Pause-DR and from Shift-IR
  jtag.scan_ir(kIrBypass);
  jtag.clock(true, false);
  jtag.clock(false, false);
  jtag.clock(true, false);
  jtag.clock(false, false);
  jtag.clock(false, false);
  jtag.run();
  expect_eq(h, "driver in Pause-DR", int(jtag.state()), int(TapState::kPauseDr));
  jtag.reset_tms();
  expect_idcode("five TMS-high edges from Pause-DR");
  jtag.clock(true, false);
  jtag.clock(true, false);
  jtag.clock(false, false);
  jtag.clock(false, false);
  jtag.clock(false, true);
  jtag.clock(false, true);
  jtag.run();
  expect_eq(h, "driver in Shift-IR", int(jtag.state()), int(TapState::kShiftIr));
  jtag.reset_tms();
  expect_idcode("five TMS-high edges from Shift-IR");

  // trst_n in Shift-DR with BYPASS selected; tdo_en drops at once
  jtag.scan_ir(kIrBypass);
  jtag.clock(true, false);
  jtag.clock(false, false);
  jtag.clock(false, false);
  jtag.run();
  expect_eq(h, "tap_tdo_en in Shift-DR", jtag.tdo_en(), 1);
  jtag.trst(true);
  h.ticks(10);
  jtag.trst(false);
  jtag.idle(1);
  expect_idcode("trst_n in Shift-DR");
  return h.errors();
}

int test_tap_refusal(const TestContext& t) {
  // Long enough to outlast the refusals made during it
  TapSpec spec = make_spec(200, 1, 64, t.seed);
  Harness h(t.argc, t.argv, t.seed, spec.part);
  load_image(h, spec);
  Jtag jtag(h);
  h.power_on_reset();
  jtag.idle(1);
  auto tap_refused = [&](const std::string& what, bool write, uint32_t addr, uint32_t data) {
    TapCapture answer = jtag.access(write, addr, data);
    if (!answer.error) h.error("TAP " + what + " accepted");
    if (write && answer.rdata) h.error("TAP " + what + " returned RDATA not 0");
  };
  auto tap_accepted = [&](const std::string& what, bool write, uint32_t addr, uint32_t data) {
    TapCapture answer = jtag.access(write, addr, data);
    if (answer.error) h.error("TAP " + what + " refused");
    return answer.rdata;
  };
  auto apb_refused = [&](const std::string& what, uint32_t addr, uint32_t data) {
    if (!h.apb(true, addr, data).slverr) h.error("APB " + what + " accepted");
  };
  auto apb_accepted = [&](const std::string& what, uint32_t addr, uint32_t data) {
    if (h.apb(true, addr, data).slverr) h.error("APB " + what + " refused");
  };

  // The TAP's own refusals while unowned
  tap_refused("SHIFT_LEN 0", true, kRegRun, 0x0000FF0F);
  tap_refused("SHIFT_LEN 201", true, kRegRun, 0x00C9FF0F);
  tap_refused("STAGGER 7", true, kRegCapture, 7u << 5);
  tap_refused("WDOG_OTP 0", true, kRegWdogOtp, 0);
  tap_refused("CTRL with two bits", true, kRegCtrl, kCtrlStart | kCtrlAbort);
  tap_refused("write to ID", true, kRegId, 0);
  tap_refused("write to RESULT", true, kRegResult, 0);
  tap_refused("write to an unmapped address", true, kUnmapped, 0);
  tap_refused("read of an unmapped address", false, kUnmapped, 0);
  tap_refused("ABORT while unowned", true, kRegCtrl, kCtrlAbort);
  expect_eq(h, "OWNER after refused TAP writes", apb_owner(h), 0);
  expect_eq(h, "ID over the TAP", tap_accepted("read of ID", false, kRegId, 0), kIdValue);

  // APB owns: every TAP request but a read is refused
  apb_accepted("RUN write", kRegRun, 0x00080103);
  expect_eq(h, "OWNER after the APB write", apb_owner(h), 1);
  tap_refused("MODE write while APB owns", true, kRegMode, 4);
  tap_refused("RUN write while APB owns", true, kRegRun, 0x00100000);
  tap_refused("START while APB owns", true, kRegCtrl, kCtrlStart);
  tap_refused("ABORT while APB owns", true, kRegCtrl, kCtrlAbort);
  tap_refused("RELEASE while APB owns", true, kRegCtrl, kCtrlRelease);
  tap_refused("LOG_CLEAR while APB owns", true, kRegCtrl, kCtrlLogClear);
  expect_eq(h, "STATUS.OWNER over the TAP", tap_accepted("read of STATUS", false, kRegStatus, 0) & 3,
            1);
  expect_eq(h, "RUN after refused TAP writes", h.read(kRegRun), 0x00080103);
  expect_eq(h, "MODE after refused TAP writes", h.read(kRegMode), 0);

  // APB releases, and the TAP's first write takes ownership and resets the
  // configuration
  apb_accepted("RELEASE", kRegCtrl, kCtrlRelease);
  expect_eq(h, "OWNER after the APB RELEASE", apb_owner(h), 0);
  expect_eq(h, "RUN kept after RELEASE", h.read(kRegRun), 0x00080103);
  tap_accepted("MODE write while unowned", true, kRegMode, 4);
  expect_eq(h, "OWNER after the TAP write", apb_owner(h), 2);
  expect_eq(h, "RUN back to reset when the TAP took ownership", h.read(kRegRun), kRunReset);
  expect_eq(h, "MODE written by the TAP", h.read(kRegMode), 4);

  // TAP owns: APB configuration and START are refused with PSLVERR
  apb_refused("MODE write while the TAP owns", kRegMode, 0);
  apb_refused("RUN write while the TAP owns", kRegRun, run_register(spec.cfg));
  apb_refused("START while the TAP owns", kRegCtrl, kCtrlStart);
  apb_accepted("ABORT with no run while the TAP owns", kRegCtrl, kCtrlAbort);
  apb_accepted("LOG_CLEAR while the TAP owns", kRegCtrl, kCtrlLogClear);
  expect_eq(h, "OWNER after APB ABORT and LOG_CLEAR", apb_owner(h), 2);
  expect_eq(h, "MODE after refused APB writes", h.read(kRegMode), 4);
  apb_accepted("RELEASE while the TAP owns and no run is active", kRegCtrl, kCtrlRelease);
  expect_eq(h, "OWNER after APB released the TAP", apb_owner(h), 0);

  // TAP owns and runs: the run lock holds for both sides, APB ABORT is accepted
  tap_configure(h, jtag, spec);
  expect_eq(h, "OWNER after the TAP configured", apb_owner(h), 2);
  tap_refused("CTRL with RELEASE and LOG_CLEAR", true, kRegCtrl, kCtrlRelease | kCtrlLogClear);
  h.begin_run();
  tap_accepted("START", true, kRegCtrl, kCtrlStart);
  h.wait_for([&] { return h.shifts_this_run >= 10; }, 20000, "shifts of the TAP's run");
  apb_refused("START during the TAP's run", kRegCtrl, kCtrlStart);
  apb_refused("MODE write during the TAP's run", kRegMode, 0);
  apb_refused("RELEASE during the TAP's run", kRegCtrl, kCtrlRelease);
  apb_refused("LOG_CLEAR during the TAP's run", kRegCtrl, kCtrlLogClear);
  tap_refused("RELEASE during its own run", true, kRegCtrl, kCtrlRelease);
  tap_refused("LOG_CLEAR during its own run", true, kRegCtrl, kCtrlLogClear);
  tap_refused("MODE write during its own run", true, kRegMode, 0);
  tap_refused("START during its own run", true, kRegCtrl, kCtrlStart);
  expect_eq(h, "RESULT during the run",
            result_code(tap_accepted("read of RESULT", false, kRegResult, 0)),
            kResultRunning);
  apb_accepted("ABORT during the TAP's run", kRegCtrl, kCtrlAbort);
  tap_wait_run_end(h, jtag, 200000);
  Log log = tap_read_log(jtag);
  expect_eq(h, "RESULT after APB ABORT", result_code(log.result), kResultAborted);
  expect_eq(h, "CAUSE after APB ABORT in the windows", log.cause, kCauseAbort);
  expect_error_pair(h, true);
  expect_idle_outputs(h);
  tap_refused("START with the log not clear", true, kRegCtrl, kCtrlStart);
  tap_accepted("LOG_CLEAR by the owner", true, kRegCtrl, kCtrlLogClear);
  expect_eq(h, "RESULT after LOG_CLEAR", h.read(kRegResult), 0);
  expect_error_pair(h, false);
  tap_accepted("RELEASE by the owner", true, kRegCtrl, kCtrlRelease);
  expect_eq(h, "OWNER after the TAP's RELEASE", apb_owner(h), 0);

  // Back-to-back updates at 40 MHz: BUSY in the capture of a scan decides
  // whether its update is dropped with OVERRUN, and two idle cycles always
  // suffice
  tap_accepted("MODE write that takes ownership", true, kRegMode, 0);
  for (int idle_cycles = 0; idle_cycles <= 3; ++idle_cycles) {
    const uint32_t first = 0x04, second = 0x10;
    tap_accepted("MODE write", true, kRegMode, 0);
    jtag.scan_command(reg_access_command(true, kRegMode, first));
    jtag.idle(idle_cycles);
    TapCapture middle = jtag.scan_command(reg_access_command(true, kRegMode, second));
    jtag.idle(2);
    TapCapture last = jtag.scan_command(kNoopCommand);
    if (last.busy) h.error("BUSY after two idle cycles at 40 MHz");
    uint32_t mode = h.read(kRegMode);
    std::string where = " with " + std::to_string(idle_cycles) + " idle cycles";
    std::printf("idle %d: BUSY %d, then OVERRUN %d, MODE 0x%x\n", idle_cycles, middle.busy,
                last.overrun, mode);
    if (idle_cycles >= 2 && middle.busy) h.error("BUSY at the capture" + where);
    if (middle.busy != last.overrun)
      h.error(std::string("update after a capture with BUSY ") + (middle.busy ? "1" : "0") +
              (last.overrun ? " dropped" : " not dropped") + where);
    if (last.overrun && mode != first) h.error("update dropped with OVERRUN but executed" + where);
    if (!last.overrun && mode != second) h.error("update neither dropped nor executed" + where);
    if (!middle.busy && (middle.error || middle.rdata)) h.error("first write's answer wrong" + where);
    jtag.idle(2);
    TapCapture after = jtag.scan_command(kNoopCommand);
    if (after.overrun) h.error("OVERRUN not cleared by the capture that showed it" + where);
  }

  // Capture-DR straight to Update-DR restarts at once with the captured bits,
  // a read of ID or VERSION, which is either dropped with OVERRUN or served
  for (int idle_cycles = 0; idle_cycles <= 2; ++idle_cycles) {
    jtag.scan_command(reg_access_command(true, kRegMode, 0x04));
    jtag.idle(idle_cycles);
    jtag.clock(true, false);
    jtag.clock(false, false);
    jtag.clock(true, false);
    jtag.clock(true, false);
    jtag.clock(false, false);
    jtag.run();
    jtag.idle(2);
    TapCapture quick = jtag.scan_command(kNoopCommand);
    std::printf("Capture-DR to Update-DR after %d idle cycles: OVERRUN %d, RDATA 0x%08x\n",
                idle_cycles, quick.overrun, quick.rdata);
    bool dropped = quick.overrun && quick.rdata == 0 && !quick.error;
    bool served = !quick.overrun && !quick.error &&
                  (quick.rdata == kIdValue || quick.rdata == h.read(kRegVersion));
    if (!dropped && !served) h.error("update straight after Capture-DR neither dropped nor served");
    jtag.idle(2);
    jtag.scan_command(kNoopCommand);
  }

  // With the controller in reset an access stays in flight: BUSY in the
  // capture, and an update meanwhile is dropped with OVERRUN
  jtag.idle(4);
  h.set_rst_n(false);
  h.ticks(4);
  jtag.scan_command(reg_access_command(true, kRegMode, 0x20));
  jtag.idle(4);
  TapCapture held = jtag.scan_command(reg_access_command(true, kRegRun, 0x00040000 | 0x0101));
  expect_eq(h, "BUSY with the controller in reset", held.busy, 1);
  jtag.idle(4);
  TapCapture dropped = jtag.scan_command(kNoopCommand);
  expect_eq(h, "BUSY still set", dropped.busy, 1);
  expect_eq(h, "OVERRUN after the update while BUSY", dropped.overrun, 1);
  h.ticks(20);
  h.set_rst_n(true);
  h.ticks(20);
  TapCapture answer = collect_answer(h, jtag);
  expect_eq(h, "answer of the access held through rst_n, ERROR", answer.error, 1);
  expect_eq(h, "answer of the access held through rst_n, RDATA", answer.rdata, 0);
  expect_eq(h, "OVERRUN of the dropped update", answer.overrun, 1);
  expect_eq(h, "MODE after rst_n", h.read(kRegMode), 0);
  expect_eq(h, "RUN after rst_n", h.read(kRegRun), kRunReset);
  expect_eq(h, "OWNER after rst_n", apb_owner(h), 0);
  return h.errors();
}

// A START held through rst_n with tck stopped is acknowledged and never run
// after the release. tck stops low in Update-DR after its falling edge, or
// one cycle later in Run-Test/Idle. A START that the clk side had not served
// before the reset answers with ERROR. One that it had served (the ports
// quiesced) may answer either way, since the acknowledge and the reset cross
// into tck through separate synchronizers.
int test_tap_rst_n_held(const TestContext& t) {
  Harness h(t.argc, t.argv, t.seed, PartitionConfig{200});
  load_default_image(h, t.seed);
  Jtag jtag(h);
  for (int stop_in_idle = 0; stop_in_idle <= 1; ++stop_in_idle) {
    for (int delay = 0; delay <= 16; ++delay) {
      int errors_before = h.errors();
      h.power_on_reset();
      jtag.idle(1);
      jtag.select_reg_access();
      h.begin_run();
      queue_to_exit1(jtag, reg_access_command(true, kRegCtrl, kCtrlStart));
      jtag.clock(true, false);
      if (stop_in_idle) jtag.clock(false, false);
      jtag.run();
      jtag.take_samples();
      uint64_t stop = h.cycle();
      while (h.cycle() < stop + uint64_t(delay)) h.tick();
      bool started = h.q_reqn() == 0;
      h.set_rst_n(false);
      h.ticks(6);
      h.set_rst_n(true);
      expect_no_run(h, 3000, "START held through rst_n");

      // tck runs again and collects the answer
      TapCapture answer = collect_answer(h, jtag);
      const char* where = stop_in_idle ? "Run-Test/Idle" : "Update-DR";
      std::printf("tck stopped in %s, rst_n %d cycles later: quiesced before the reset %d, "
                  "ERROR %d RDATA 0x%x\n",
                  where, delay, started, answer.error, answer.rdata);
      if (!started) expect_eq(h, "ERROR of a START not served before rst_n", answer.error, 1);
      expect_eq(h, "RDATA of the START held through rst_n", answer.rdata, 0);
      expect_eq(h, "OWNER after rst_n", apb_owner(h), 0);
      expect_eq(h, "RESULT after rst_n", h.read(kRegResult), 0);
      expect_eq(h, "STATUS.RUN_ACTIVE after rst_n", (h.read(kRegStatus) >> 2) & 1, 0);
      expect_no_run(h, 500, "after the answer");
      expect_eq(h, "TAP read of ID after the dropped START", jtag.read(kRegId), kIdValue);
      if (h.errors() != errors_before)
        std::printf("failing case: tck stopped in %s, rst_n %d cycles later\n", where, delay);
    }
  }
  return h.errors();
}

// rst_n alone at swept moments of a TAP START with tck running. A request
// raised after the release is served, one held through it is dropped, and
// none runs after the release.
int test_tap_rst_n_mid_access(const TestContext& t) {
  Harness h(t.argc, t.argv, t.seed, PartitionConfig{200});
  load_default_image(h, t.seed);
  Jtag jtag(h);
  const int low_cycles = 6;
  for (int delay = -12; delay <= 40; delay += 2) {
    int errors_before = h.errors();
    h.power_on_reset();
    jtag.idle(1);
    jtag.select_reg_access();
    h.begin_run();
    int quiesce_before = int(h.quiesce_count);
    queue_to_exit1(jtag, reg_access_command(true, kRegCtrl, kCtrlStart));
    jtag.clock(true, false);
    for (int n = 0; n < 8; ++n) jtag.clock(false, false);

    // At 40 MHz the Update-DR falling edge is 12 clk edges after Exit1-DR
    uint64_t anchor = 0, assert_edge = 0, release_edge = 0;
    while (!jtag.queue_empty() || !release_edge) {
      if (anchor && !assert_edge && int64_t(h.cycle() + 1) - int64_t(anchor + 12) >= delay) {
        h.set_rst_n(false);
        assert_edge = h.cycle() + 1;
      } else if (assert_edge && !release_edge && h.cycle() + 1 >= assert_edge + low_cycles) {
        h.set_rst_n(true);
        release_edge = h.cycle() + 1;
      }
      h.tick();
      if (!anchor && jtag.state() == TapState::kExit1Dr) anchor = h.cycle();
    }
    jtag.take_samples();
    uint64_t update = jtag.update_dr_edges.back();
    TapCapture answer = collect_answer(h, jtag);
    h.ticks(2000);
    int runs = int(h.quiesce_count) - quiesce_before;
    uint32_t owner = apb_owner(h);
    int64_t from_assert = int64_t(update) - int64_t(assert_edge);
    int64_t from_release = int64_t(update) - int64_t(release_edge);
    std::printf("update %+lld edges from rst_n falling, %+lld from rising: ERROR %d, runs %d, "
                "OWNER %u\n",
                (long long)from_assert, (long long)from_release, answer.error, runs, owner);
    expect_eq(h, "RDATA of a START", answer.rdata, 0);
    if (from_release >= 2) {
      expect_eq(h, "START raised after the release, ERROR", answer.error, 0);
      expect_eq(h, "START raised after the release, runs", runs, 1);
      expect_eq(h, "START raised after the release, OWNER", owner, 2);
    } else if (from_assert >= 0 && from_release < 0) {
      expect_eq(h, "START raised in reset, ERROR", answer.error, 1);
      expect_eq(h, "START raised in reset, runs", runs, 0);
      expect_eq(h, "START raised in reset, OWNER", owner, 0);
    } else if (from_assert < 0) {
      // Served before the reset and wiped by it, or held and dropped
      if (runs > 1 || h.q_reqn() != kAllPortsAwake)
        h.error("START cut by rst_n runs after the release");
      expect_eq(h, "OWNER after rst_n", owner, 0);
      expect_eq(h, "RESULT after rst_n", h.read(kRegResult), 0);
    }
    expect_eq(h, "TAP read of ID after rst_n", jtag.read(kRegId), kIdValue);
    if (owner == 2) abort_and_wait(h);
    if (h.errors() != errors_before)
      std::printf("failing case: rst_n %d cycles from Update-DR\n", delay);
  }
  return h.errors();
}

int test_tap_trst_mid_access(const TestContext& t) {
  TapSpec spec = make_spec(16, 1, 6, t.seed);
  Harness h(t.argc, t.argv, t.seed, spec.part);
  load_image(h, spec);
  Jtag jtag(h);
  const uint32_t run_value = 0x00100502;

  // trst_n at rest after an odd and an even number of accesses invents none
  for (int accesses = 1; accesses <= 2; ++accesses) {
    h.power_on_reset();
    jtag.idle(1);
    const uint32_t modes[] = {0x04, 0x14};
    for (int n = 0; n < accesses; ++n)
      if (!jtag.write(kRegMode, modes[n])) h.error("TAP MODE write refused");
    if (!h.write(kRegCtrl, kCtrlRelease)) h.error("APB RELEASE refused");
    jtag.trst(true);
    h.ticks(20);
    jtag.trst(false);
    h.ticks(300);
    std::string where = " after trst_n at rest, " + std::to_string(accesses) + " accesses before";
    expect_eq(h, "OWNER" + where, apb_owner(h), 0);
    expect_eq(h, "MODE" + where, h.read(kRegMode), modes[accesses - 1]);
    jtag.idle(1);
    jtag.select_reg_access();
    TapCapture cleared = jtag.scan_command(kNoopCommand);
    expect_eq(h, "capture after trst_n, RDATA" + where, cleared.rdata, 0);
    expect_eq(h, "capture after trst_n, ERROR BUSY OVERRUN" + where,
              cleared.error | cleared.busy << 1 | cleared.overrun << 2, 0);
  }

  // trst_n swept over an access that takes ownership: served once or not at all
  for (int delay = -2; delay <= 40; delay += 2) {
    int errors_before = h.errors();
    h.power_on_reset();
    jtag.idle(1);
    jtag.select_reg_access();
    queue_to_exit1(jtag, reg_access_command(true, kRegRun, run_value));
    jtag.clock(true, false);
    for (int n = 0; n < 8; ++n) jtag.clock(false, false);
    size_t updates_before = jtag.update_dr_edges.size();
    uint64_t update = 0;
    bool pulsed = false;
    while (!jtag.queue_empty()) {
      h.tick();
      if (!update && jtag.update_dr_edges.size() > updates_before) update = jtag.update_dr_edges.back();
      if (!pulsed && update && int64_t(h.cycle()) - int64_t(update) >= delay) {
        jtag.trst(true);
        pulsed = true;
        break;
      }
      if (!pulsed && delay < 0 && jtag.state() == TapState::kUpdateDr) {
        jtag.trst(true);
        pulsed = true;
        break;
      }
    }
    jtag.take_samples();
    h.ticks(8);
    jtag.trst(false);

    // An access in the first tck cycle after trst_n
    jtag.idle(1);
    jtag.select_reg_access();
    TapCapture cleared = jtag.scan_command(reg_access_command(false, kRegRun, 0));
    TapCapture first = collect_answer(h, jtag);
    h.ticks(200);
    uint32_t owner = apb_owner(h);
    uint32_t run = h.read(kRegRun);
    std::printf("trst_n %d cycles after Update-DR: OWNER %u RUN 0x%08x\n", delay, owner, run);
    expect_eq(h, "capture after trst_n, RDATA", cleared.rdata, 0);
    expect_eq(h, "capture after trst_n, ERROR BUSY OVERRUN",
              cleared.error | cleared.busy << 1 | cleared.overrun << 2, 0);
    expect_eq(h, "first access after trst_n, ERROR", first.error, 0);
    expect_eq(h, "first access after trst_n reads RUN", first.rdata, run);
    if (!((owner == 2 && run == run_value) || (owner == 0 && run == kRunReset)))
      h.error("access cut by trst_n neither served once nor dropped");
    if (owner == 2 && !h.write(kRegCtrl, kCtrlRelease)) h.error("APB RELEASE refused");
    h.ticks(300);
    expect_eq(h, "OWNER stays 0, no late replay", apb_owner(h), 0);
    if (h.errors() != errors_before) std::printf("failing case: trst_n %d cycles after Update-DR\n", delay);
  }

  // trst_n in the middle of a run the TAP started: the run goes on
  h.power_on_reset();
  jtag.idle(1);
  tap_configure(h, jtag, spec);
  h.begin_run();
  if (jtag.access(true, kRegCtrl, kCtrlStart).error) h.error("TAP START refused");
  h.wait_for([&] { return h.shifts_this_run >= 30; }, 20000, "shifts of the TAP's run");
  jtag.trst(true);
  h.ticks(30);
  jtag.trst(false);
  jtag.idle(1);
  tap_wait_run_end(h, jtag, 200000);
  expect_eq(h, "OWNER after trst_n in the run", jtag.read(kRegStatus) & 3, 2);
  Log log = tap_read_log(jtag);
  expect_prediction(h, log, predict(spec.cfg, spec.records, spec.part));
  expect_idle_outputs(h);
  return h.errors();
}

int test_tap_tck_stop(const TestContext& t) {
  TapSpec spec = make_spec(20, 2, 3, t.seed);
  Harness h(t.argc, t.argv, t.seed, spec.part);
  load_image(h, spec);
  Jtag jtag(h);
  h.power_on_reset();
  jtag.idle(1);
  jtag.select_reg_access();

  // Stopped in Shift-DR: nothing happens until the update
  const uint32_t mode = mode_register(spec.cfg);
  uint64_t command = reg_access_command(true, kRegMode, mode);
  jtag.clock(true, false);
  jtag.clock(false, false);
  jtag.clock(false, false);
  for (int n = 0; n < 20; ++n) jtag.clock(false, (command >> n) & 1);
  jtag.run();
  h.ticks(5000);
  expect_eq(h, "OWNER with tck stopped in Shift-DR", apb_owner(h), 0);
  for (int n = 20; n < kRegAccessLength; ++n)
    jtag.clock(n == kRegAccessLength - 1, (command >> n) & 1);
  jtag.clock(true, false);
  jtag.clock(false, false);
  jtag.run();
  TapCapture answer = collect_answer(h, jtag);
  expect_eq(h, "MODE write after the stop, ERROR", answer.error, 0);
  expect_eq(h, "OWNER after the MODE write", apb_owner(h), 2);
  if (!jtag.write(kRegRun, run_register(spec.cfg))) h.error("RUN write refused");

  // Stopped low right after Update-DR: the clk side starts the run on its own
  h.begin_run();
  queue_to_exit1(jtag, reg_access_command(true, kRegCtrl, kCtrlStart));
  jtag.clock(true, false);
  jtag.run();
  jtag.take_samples();
  if (!wait_quiesce(h, 400)) h.error("START not acted on with tck stopped after Update-DR");
  h.ticks(1000);

  // Stopped high in Run-Test/Idle during the run
  jtag.clock(false, false);
  jtag.queue_level(true, false, false);
  jtag.run();
  h.ticks(3000);
  jtag.queue_level(false, false, false);
  jtag.run();
  answer = collect_answer(h, jtag);
  expect_eq(h, "START answer after the stops, ERROR", answer.error, 0);
  tap_wait_run_end(h, jtag, 400000);
  Log log = tap_read_log(jtag);
  expect_prediction(h, log, predict(spec.cfg, spec.records, spec.part));
  expect_idle_outputs(h);
  return h.errors();
}

int test_tap_first_after_reset(const TestContext& t) {
  Harness h(t.argc, t.argv, t.seed, PartitionConfig{200});
  load_default_image(h, t.seed);
  Jtag jtag(h);

  // trst_n: the TAP stays in Test-Logic-Reset for two rising edges whatever
  // tap_tms is, and IDCODE and a REG_ACCESS follow at once
  h.power_on_reset();
  jtag.idle(1);
  jtag.scan_ir(kIrBypass);
  jtag.trst(true);
  h.ticks(6);
  jtag.trst(false);
  jtag.clear_reset_hold();
  jtag.clock(false, false);
  jtag.clock(true, false);
  jtag.clock(false, false);
  jtag.run();
  std::vector<bool> out = jtag.scan_dr(std::vector<bool>(32 + 1, false));
  uint32_t id = 0;
  for (int n = 0; n < 32; ++n) id |= uint32_t(out[n]) << n;
  expect_eq(h, "IDCODE right after the two reset edges that follow trst_n", id, kIdcode);
  jtag.trst(true);
  h.ticks(6);
  jtag.trst(false);
  uint64_t release = h.cycle();
  jtag.idle(1);
  expect_eq(h, "Capture-IR right after trst_n", jtag.scan_ir(kIrRegAccess), kIrCapture);
  expect_eq(h, "first REG_ACCESS after trst_n reads ID", jtag.read(kRegId), kIdValue);
  if (!jtag.write(kRegMode, 4)) h.error("first TAP write after trst_n refused");
  expect_eq(h, "MODE written right after trst_n", h.read(kRegMode), 4);
  std::printf("trst_n: first tck edge 1 clk cycle after release, write done by cycle %llu\n",
              (unsigned long long)(h.cycle() - release));

  // rst_n: a START raised around the release. Held through it, it is dropped
  // with ERROR; raised once the controller runs, it is served.
  for (int offset = -4; offset <= 8; ++offset) {
    int errors_before = h.errors();
    h.power_on_reset();
    jtag.idle(1);
    jtag.select_reg_access();
    h.set_rst_n(false);
    h.begin_run();
    int quiesce_before = int(h.quiesce_count);
    queue_to_exit1(jtag, reg_access_command(true, kRegCtrl, kCtrlStart));
    jtag.run();
    jtag.take_samples();

    // A clock() queued at cycle q has its Update-DR falling edge at q + 5
    uint64_t release_edge = h.cycle() + 20;
    uint64_t queue_at = release_edge + offset - 5;
    bool released = false, queued = false;
    while (!released || !queued || !jtag.queue_empty()) {
      if (!released && h.cycle() + 1 == release_edge) {
        h.set_rst_n(true);
        released = true;
      }
      if (!queued && h.cycle() == queue_at) {
        jtag.clock(true, false);
        queued = true;
      }
      h.tick();
    }
    int64_t seen = int64_t(jtag.update_dr_edges.back()) - int64_t(release_edge);
    TapCapture answer = collect_answer(h, jtag);
    h.ticks(200);
    uint32_t owner = apb_owner(h);
    int runs = int(h.quiesce_count) - quiesce_before;
    std::printf("START update edge %+lld from the first clk edge after rst_n rose: ERROR %d, "
                "OWNER %u, runs %d\n",
                (long long)seen, answer.error, owner, runs);
    expect_eq(h, "update edge placed", seen, offset);
    expect_eq(h, "RDATA of a START", answer.rdata, 0);
    if (seen < 0) {
      expect_eq(h, "START held through rst_n, ERROR", answer.error, 1);
      expect_eq(h, "START held through rst_n, runs", runs, 0);
    } else if (seen >= 1) {
      // The controller runs from the second clk edge after rst_n rises
      expect_eq(h, "START raised once the controller runs, ERROR", answer.error, 0);
      expect_eq(h, "START raised once the controller runs, runs", runs, 1);
      expect_eq(h, "START raised once the controller runs, OWNER", owner, 2);
    } else if (!((answer.error && runs == 0 && owner == 0) || (!answer.error && runs == 1))) {
      h.error("START at the rst_n release neither dropped nor served once");
    }
    if (runs) abort_and_wait(h);
    if (h.errors() != errors_before)
      std::printf("failing case: update edge %+lld after rst_n release\n", (long long)seen);
  }

  // rst_b_n: the lost clk_b phase is logged, and a TAP read right after the
  // release is served
  h.power_on_reset();
  jtag.idle(1);
  jtag.select_reg_access();
  h.ticks(50);
  h.set_rst_b_n(false);
  h.ticks(20);
  queue_to_exit1(jtag, reg_access_command(false, kRegStatus, 0));
  jtag.run();
  jtag.take_samples();
  h.set_rst_b_n(true);
  jtag.clock(true, false);
  jtag.clock(false, false);
  jtag.run();
  TapCapture status = collect_answer(h, jtag);
  expect_eq(h, "STATUS read right after rst_b_n, ERROR", status.error, 0);
  h.ticks(100);
  expect_eq(h, "RESULT after rst_b_n alone, over the TAP", result_code(jtag.read(kRegResult)),
            kResultBistFault);
  expect_eq(h, "CAUSE after rst_b_n alone, over the TAP", jtag.read(kRegCause), kCauseClkBLost);
  return h.errors();
}

int run_tck_rate(const TestContext& t, const std::vector<double>& rates, int phases) {
  TapSpec spec = make_spec(24, 2, 3, t.seed);
  Harness h(t.argc, t.argv, t.seed, spec.part);
  load_image(h, spec);
  Jtag jtag(h);
  jtag.strict_turnaround = rates.front() >= 39e6;
  for (double rate : rates) {
    for (int phase = 0; phase < phases; ++phase) {
      int errors_before = h.errors();
      jtag.set_rate(rate);
      h.power_on_reset();
      jtag.delay_ps((phase + 1) * 3125.0);
      jtag.idle(1);
      tap_run_and_check(h, jtag, spec);
      std::printf("tck %.3f MHz, phase %d: %d errors, %d BUSY polls\n", rate / 1e6, phase,
                  h.errors() - errors_before, jtag.busy_polls());
      if (!jtag.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
    }
  }
  return h.errors();
}

int test_tap_tck_40mhz(const TestContext& t) { return run_tck_rate(t, {40e6, 39.7e6}, 4); }

// About 2.1 MHz with tck edges walking over the clk phases
int test_tap_tck_slow(const TestContext& t) { return run_tck_rate(t, {2.1e6}, 1); }

// Ticks until the error pair reads no error, returning the clk edge or 0
uint64_t wait_error_clear(Harness& h, int max_cycles) {
  for (int n = 0; n < max_cycles; ++n) {
    if (!h.safe_err_p()) return h.cycle();
    h.tick();
  }
  return h.safe_err_p() ? 0 : h.cycle();
}

// APB and TAP START while unowned, swept so that the TAP request reaches the
// register file in the exact clk edge of the APB write. The TAP request's
// edge is found from the ports three ways, which must agree: the delay from
// an accepted APB START to q_reqn applied to a TAP START alone, and APB reads
// of RESULT, loaded at their setup edge, placed around a TAP START and a TAP
// LOG_CLEAR alone. Every experiment starts from the same clk phase.
int test_tap_same_cycle_start(const TestContext& t) {
  Harness h(t.argc, t.argv, t.seed, PartitionConfig{200});
  load_default_image(h, t.seed);
  Jtag jtag(h);
  auto align = [&] {
    while (h.cycle() % 8) h.tick();
  };

  // Delays from the APB write edge, 2 edges after start_apb, to the ports
  align();
  h.power_on_reset();
  h.begin_run();
  uint64_t apb_start = h.cycle();
  h.start_apb(true, kRegCtrl, kCtrlStart);
  uint64_t fall = wait_quiesce(h, 400);
  if (!fall) return h.errors() + 1;
  const int64_t start_latency = int64_t(fall) - int64_t(apb_start + 2);
  abort_and_wait(h);
  if (!h.write(kRegCtrl, kCtrlRelease)) h.error("APB RELEASE refused");
  apb_start = h.cycle();
  h.start_apb(true, kRegCtrl, kCtrlLogClear);
  uint64_t clear = wait_error_clear(h, 400);
  if (!clear) return h.errors() + 1;
  const int64_t clear_latency = int64_t(clear) - int64_t(apb_start + 2);
  std::printf("APB write edge to q_reqn after START %lld, to the error pair after LOG_CLEAR %lld\n",
              (long long)start_latency, (long long)clear_latency);

  // The TAP scan from an aligned edge; returns the Exit1-DR edge. tick_hook
  // runs before every tick of the scan. An update starts on the falling tck
  // edge in Update-DR, before the scan's last tck cycle, so q_reqn and the
  // error pair are watched after every tick from the start of the scan:
  // scan_fall is the first edge with every q_reqn low and scan_clear the first
  // with the error pair clear (0 when not seen). The scan runs on in
  // Run-Test/Idle with tck stopped until kScanRunOut edges after Exit1-DR, so
  // that a hook may place an APB access at any edge it measures.
  constexpr uint64_t kScanRunOut = 48;
  uint64_t scan_fall = 0, scan_clear = 0;
  auto tap_scan = [&](int phase, uint32_t ctrl, bool power_on,
                      const std::function<void(uint64_t anchor)>& tick_hook) {
    align();
    if (power_on) {
      h.power_on_reset();
    } else {
      jtag.trst(true);
      h.ticks(4);
      jtag.trst(false);
      h.ticks(4);
    }
    jtag.idle(1);
    jtag.select_reg_access();
    // delay_ps only holds the next edge back, and the next edge is already
    // half a tck period away, so the phase is added to that half period
    jtag.delay_ps(jtag.half_period_ps() + phase * 3125.0);
    scan_fall = 0;
    scan_clear = 0;
    if (h.q_reqn() != kAllPortsAwake) h.error("q_reqn not all high when the scan starts");
    bool error_set = h.safe_err_p();
    queue_to_exit1(jtag, reg_access_command(true, kRegCtrl, ctrl));
    jtag.clock(true, false);
    jtag.clock(false, false);
    uint64_t anchor = 0;
    while (!jtag.queue_empty() || !h.apb_done() || (anchor && h.cycle() < anchor + kScanRunOut)) {
      if (tick_hook) tick_hook(anchor);
      h.tick();
      if (!anchor && jtag.state() == TapState::kExit1Dr) anchor = h.cycle();
      if (!scan_fall && h.q_reqn() == 0) scan_fall = h.cycle();
      if (error_set && !scan_clear && !h.safe_err_p()) scan_clear = h.cycle();
    }
    jtag.take_samples();
    if (!anchor) h.error("the scan never reached Exit1-DR");
    if (scan_fall && scan_fall <= anchor)
      h.error("every q_reqn fell at edge " + std::to_string(scan_fall) +
              ", before the scan's Exit1-DR at edge " + std::to_string(anchor));
    return anchor;
  };

  const int phases = 8;  // one 40 MHz tck period
  int contests = 0;
  std::set<uint64_t> anchor_phases;  // Exit1-DR edges modulo 8, one per phase
  for (int phase = 0; phase < phases; ++phase) {
    // TAP START alone
    h.begin_run();
    uint64_t anchor = tap_scan(phase, kCtrlStart, true, nullptr);
    anchor_phases.insert(anchor % phases);
    fall = scan_fall ? scan_fall : wait_quiesce(h, 400);
    if (!fall) {
      h.error("TAP START never reached q_reqn");
      return h.errors();
    }
    const int64_t tap_offset = int64_t(fall) - start_latency - int64_t(anchor);
    expect_eq(h, "TAP START answer, ERROR", collect_answer(h, jtag).error, 0);
    expect_eq(h, "OWNER after the TAP's START", apb_owner(h), 2);
    abort_and_wait(h);

    // TAP LOG_CLEAR alone, on the same tck timeline
    align();
    h.power_on_reset();
    h.begin_run();
    if (!h.write(kRegCtrl, kCtrlStart)) h.error("APB START refused");
    abort_and_wait(h);
    if (!h.write(kRegCtrl, kCtrlRelease)) h.error("APB RELEASE refused");
    uint64_t clear_anchor = tap_scan(phase, kCtrlLogClear, false, nullptr);
    clear = scan_clear ? scan_clear : wait_error_clear(h, 400);
    if (!clear) {
      h.error("TAP LOG_CLEAR never cleared the error pair");
      return h.errors();
    }
    const int64_t clear_offset = int64_t(clear) - clear_latency - int64_t(clear_anchor);
    // The error pair's delay after LOG_CLEAR is not specified and differs
    // between the sides, so it is printed and not checked
    std::printf("phase %d: TAP request served %lld edges after Exit1-DR by q_reqn, error pair "
                "clear gives %lld\n",
                phase, (long long)tap_offset, (long long)clear_offset);

    // Reads of RESULT by APB, whose data are loaded at the setup edge, see
    // either request from the edge after it was served
    auto read_offset = [&](uint32_t ctrl, uint32_t new_result) -> int64_t {
      for (int64_t offset = tap_offset - 2; offset <= tap_offset + 4; ++offset) {
        bool start = ctrl == kCtrlStart;
        if (!start) {
          align();
          h.power_on_reset();
          h.begin_run();
          if (!h.write(kRegCtrl, kCtrlStart)) h.error("APB START refused");
          abort_and_wait(h);
          if (!h.write(kRegCtrl, kCtrlRelease)) h.error("APB RELEASE refused");
        }
        h.begin_run();
        bool called = false;
        tap_scan(phase, ctrl, start, [&](uint64_t seen_anchor) {
          if (!seen_anchor || called || h.cycle() + 1 != seen_anchor + uint64_t(offset)) return;
          h.start_apb(false, kRegResult, 0);
          called = true;
        });
        if (!called || !h.apb_last().ok) {
          h.error("APB read of RESULT could not be placed at offset " + std::to_string(offset));
          return -1;
        }
        uint32_t seen = result_code(h.apb_last().rdata);
        if (start) {
          wait_quiesce(h, 400);
          abort_and_wait(h);
        }
        if (seen == new_result) return offset == tap_offset - 2 ? -1 : offset - 1;
      }
      return -1;
    };
    int64_t start_read = read_offset(kCtrlStart, kResultRunning);
    int64_t clear_read = read_offset(kCtrlLogClear, kResultNone);
    std::printf("phase %d: by APB reads of RESULT, START %lld, LOG_CLEAR %lld\n", phase,
                (long long)start_read, (long long)clear_read);
    // The contests still run on the q_reqn measure when the measures differ,
    // so that every case is reported
    if (start_read != tap_offset || clear_read != tap_offset)
      h.error("the TAP request edge measured from q_reqn and from RESULT reads differ");

    for (int skew = -2; skew <= 2; ++skew) {
      // skew is the APB write edge minus the TAP request's edge
      int errors_before = h.errors();
      h.begin_run();
      uint64_t apb_call = 0;
      bool apb_started = false;
      uint64_t contest_anchor = tap_scan(phase, kCtrlStart, true, [&](uint64_t seen_anchor) {
        if (!seen_anchor || apb_started) return;
        if (!apb_call) apb_call = uint64_t(int64_t(seen_anchor) + tap_offset + skew - 2);
        if (h.cycle() == apb_call) {
          h.start_apb(true, kRegCtrl, kCtrlStart);
          apb_started = true;
        }
      });
      if (!apb_started) {
        h.error("APB START could not be placed");
        return h.errors();
      }
      int64_t tap_edge = int64_t(contest_anchor) + tap_offset;
      int64_t apb_edge = int64_t(apb_call) + 2;
      bool apb_refused = h.apb_last().slverr;
      TapCapture answer = collect_answer(h, jtag);
      uint32_t owner = apb_owner(h);
      uint32_t result = h.read(kRegResult);
      std::printf("phase %d skew %+d: APB edge %lld, TAP edge %lld, PSLVERR %d, TAP ERROR %d, "
                  "OWNER %u, RESULT %u\n",
                  phase, skew, (long long)apb_edge, (long long)tap_edge, apb_refused,
                  answer.error, owner, result_code(result));
      expect_eq(h, "RESULT while the winner's run is active", result_code(result), kResultRunning);
      if (skew <= 0) {
        // APB first or in the same edge: APB owns and starts, the TAP is refused
        expect_eq(h, "APB PSLVERR", apb_refused, 0);
        expect_eq(h, "TAP ERROR", answer.error, 1);
        expect_eq(h, "STATUS.OWNER", owner, 1);
      } else {
        expect_eq(h, "APB PSLVERR", apb_refused, 1);
        expect_eq(h, "TAP ERROR", answer.error, 0);
        expect_eq(h, "STATUS.OWNER", owner, 2);
      }
      abort_and_wait(h);
      expect_eq(h, "RESULT after ABORT", result_code(h.read(kRegResult)), kResultAborted);
      ++contests;
      if (h.errors() != errors_before)
        std::printf("failing case: phase %d skew %+d\n", phase, skew);
    }
  }
  std::printf("%d contests\n", contests);
  if (int(anchor_phases.size()) != phases)
    h.error("the scans reached Exit1-DR in " + std::to_string(anchor_phases.size()) +
            " distinct clk phases, not " + std::to_string(phases));
  if (contests != phases * 5)
    h.error(std::to_string(contests) + " contests ran, not " + std::to_string(phases * 5));
  return h.errors();
}

// Ownership rules from the register specification, for the random test
struct OwnershipModel {
  static constexpr int kApb = 1, kTap = 2;
  int owner = 0;
  bool log_held = false;
  std::map<uint32_t, uint32_t> config;

  static std::map<uint32_t, uint32_t> reset_config() {
    return {{kRegMode, 0},          {kRegRun, kRunReset},       {kRegCapture, 0},
            {kRegDroop, 0x10000040}, {kRegWdogQch, 4096},        {kRegWdogOtp, 1024},
            {kRegWdogReset, 65535},  {kRegWdogProgress, 4096}};
  }
  OwnershipModel() : config(reset_config()) {}

  bool may_configure(int side) const { return owner == side || owner == 0; }
  void take(int side) {
    if (owner == 0) {
      owner = side;
      config = reset_config();
    }
  }
  bool config_write(int side, uint32_t addr, uint32_t value, bool legal) {
    if (!may_configure(side) || !legal) return false;
    take(side);
    config[addr] = value;
    return true;
  }
  bool start(int side) {
    if (!may_configure(side) || log_held) return false;
    take(side);
    return true;
  }
  bool release(int side) {
    if (owner != side && side != kApb) return false;
    owner = 0;
    return true;
  }
  bool log_clear(int side) {
    if (owner != side && side != kApb && owner != 0) return false;
    log_held = false;
    return true;
  }
};

// A legal or illegal value for a configuration register, reserved bits 0
uint32_t random_config_value(std::mt19937_64& rng, uint32_t addr, bool& legal) {
  legal = rng() % 4 != 0;
  switch (addr) {
    case kRegMode:
      // BIST mode only, so an accepted START always makes a long BIST run
      legal = true;
      return uint32_t(rng() & 0x6) | uint32_t(rng() & 3) << 4;
    case kRegRun: {
      uint32_t length = legal ? 1 + uint32_t(rng() % 200) : (rng() & 1 ? 0 : 201 + uint32_t(rng() % 55));
      return uint32_t(rng() & 0xF) | uint32_t(rng() & 0xFF) << 8 | length << 16;
    }
    case kRegCapture:
      return uint32_t(rng() & 0x1F) | (legal ? uint32_t(rng() % 7) : 7u) << 5;
    case kRegDroop:
      return uint32_t(rng() & 0xFFF) | (legal ? uint32_t(64 + rng() % 0xFFC0) : 0u) << 16;
    default:
      return legal ? uint32_t(2000 + rng() % 63536) : 0u;
  }
}

// Interleaved APB and TAP requests, each finished before the next, against
// the ownership and run-lock rules. Runs start only from the reset
// configuration or a long one and are aborted by either allowed side.
int test_tap_ownership_random(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  Harness h(t.argc, t.argv, t.seed, PartitionConfig{200});
  load_default_image(h, t.seed);
  Jtag jtag(h);
  h.power_on_reset();
  jtag.idle(1);
  OwnershipModel model;
  const uint32_t config_regs[] = {kRegMode,   kRegRun,       kRegCapture,   kRegDroop,
                                  kRegWdogQch, kRegWdogOtp, kRegWdogReset, kRegWdogProgress};
  const char* side_name[] = {"", "APB", "TAP"};
  int accepted = 0, refused = 0, runs = 0;

  // Returns whether the request was accepted
  auto request = [&](int side, bool write, uint32_t addr, uint32_t data, uint32_t pprot,
                     uint32_t pstrb, uint32_t* rdata) {
    if (side == OwnershipModel::kApb) {
      ApbResult result = h.apb(write, addr, data, pprot, pstrb);
      if (rdata) *rdata = result.rdata;
      return !result.slverr;
    }
    TapCapture answer = jtag.access(write, addr, data);
    if (rdata) *rdata = answer.rdata;
    return !answer.error;
  };
  auto check = [&](int op, int side, const std::string& what, bool seen, bool expected) {
    (seen ? accepted : refused)++;
    if (seen != expected)
      h.error("op " + std::to_string(op) + ": " + side_name[side] + " " + what + " " +
              (seen ? "accepted" : "refused") + ", expected " + (expected ? "accepted" : "refused"));
  };

  for (int op = 0; op < 160 && h.errors() < 5; ++op) {
    int side = 1 + int(rng() % 2);
    int kind = int(rng() % 10);
    if (kind <= 3) {
      uint32_t addr = config_regs[rng() % 8];
      bool legal = true;
      uint32_t value = random_config_value(rng, addr, legal);
      uint32_t pprot = 1, pstrb = 0xF;
      if (side == OwnershipModel::kApb && rng() % 8 == 0) {
        if (rng() & 1) pprot = 0; else pstrb = 0x7;
        legal = false;
      }
      bool seen = request(side, true, addr, value, pprot, pstrb, nullptr);
      check(op, side, "write of " + std::to_string(addr), seen,
            model.config_write(side, addr, value, legal));
    } else if (kind == 4) {
      uint32_t addr = config_regs[rng() % 8], value = 0;
      if (!request(side, false, addr, 0, 1, 0xF, &value)) h.error("read refused");
      expect_eq(h, "op " + std::to_string(op) + " read of " + std::to_string(addr), value,
                model.config[addr]);
      uint32_t status = 0;
      request(side, false, kRegStatus, 0, 1, 0xF, &status);
      expect_eq(h, "op " + std::to_string(op) + " STATUS.OWNER", status & 3, model.owner);
    } else if (kind == 5) {
      if (side == OwnershipModel::kTap && model.owner == 0) continue;
      check(op, side, "RELEASE", request(side, true, kRegCtrl, kCtrlRelease, 1, 0xF, nullptr),
            model.release(side));
    } else if (kind == 6) {
      check(op, side, "LOG_CLEAR", request(side, true, kRegCtrl, kCtrlLogClear, 1, 0xF, nullptr),
            model.log_clear(side));
    } else if (kind == 7) {
      bool expected = side == OwnershipModel::kApb || model.owner == side;
      check(op, side, "ABORT with no run", request(side, true, kRegCtrl, kCtrlAbort, 1, 0xF, nullptr),
            expected);
    } else {
      // An accepted START is made only when the run will be long: the reset
      // run length, or a START that takes ownership and so resets it. A
      // short run could end in the middle of the checks below.
      OwnershipModel trial = model;
      bool expected = trial.start(side);
      bool long_run = model.owner == 0 || model.config[kRegRun] == kRunReset;
      if (expected && !long_run) continue;
      h.begin_run();
      bool seen = request(side, true, kRegCtrl, kCtrlStart, 1, 0xF, nullptr);
      check(op, side, "START", seen, expected);
      if (!expected || !seen) continue;
      model = trial;
      ++runs;

      // Requests during the run, then an abort by a side allowed to
      for (int n = 0; n < 3; ++n) {
        int other = 1 + int(rng() % 2);
        uint32_t addr = config_regs[rng() % 8];
        bool legal = true;
        uint32_t value = random_config_value(rng, addr, legal);
        check(op, other, "write during a run", request(other, true, addr, value, 1, 0xF, nullptr),
              false);
        check(op, other, "START during a run",
              request(other, true, kRegCtrl, kCtrlStart, 1, 0xF, nullptr), false);
        check(op, other, "RELEASE during a run",
                request(other, true, kRegCtrl, kCtrlRelease, 1, 0xF, nullptr), false);
        check(op, other, "LOG_CLEAR during a run",
              request(other, true, kRegCtrl, kCtrlLogClear, 1, 0xF, nullptr), false);
      }
      int aborter = model.owner == OwnershipModel::kTap && (rng() & 1) ? OwnershipModel::kTap
                                                                       : OwnershipModel::kApb;
      int non_owner = 3 - model.owner;
      if (non_owner == OwnershipModel::kTap)
        check(op, non_owner, "ABORT of a run it does not own",
              request(non_owner, true, kRegCtrl, kCtrlAbort, 1, 0xF, nullptr), false);
      check(op, aborter, "ABORT of the run",
            request(aborter, true, kRegCtrl, kCtrlAbort, 1, 0xF, nullptr), true);
      h.wait_run_end(200000);
      expect_eq(h, "op " + std::to_string(op) + " RESULT after the abort",
                result_code(h.read(kRegResult)), kResultAborted);
      model.log_held = true;
    }
  }
  std::printf("%d accepted, %d refused, %d runs\n", accepted, refused, runs);
  return h.errors();
}

// A manufacturing run configured, started and read back over the TAP
int test_tap_mfg_run(const TestContext& t) {
  TapSpec spec;
  spec.cfg.mode = 1;
  spec.cfg.shift_len = 12;
  spec.cfg.interval_last = 0;
  spec.cfg.pattern_last = 5;
  spec.cfg.mfg_capture.pulses_a = 2;
  spec.cfg.mfg_capture.pulses_b = 1;
  spec.cfg.mfg_capture.stagger = 1;
  spec.part.length = 12;
  spec.part.logic_seed = t.seed * 977 + 3;
  spec.records.resize(1);
  Harness h(t.argc, t.argv, t.seed, spec.part);
  Jtag jtag(h);
  h.power_on_reset();
  jtag.idle(1);
  tap_configure(h, jtag, spec);
  h.begin_run();
  if (jtag.access(true, kRegCtrl, kCtrlStart).error) h.error("TAP START refused");
  tap_wait_run_end(h, jtag, 400000);
  RunPrediction p = predict(spec.cfg, spec.records, spec.part);
  expect_eq(h, "model result", p.result, kResultComplete);
  expect_eq(h, "RESULT", jtag.read(kRegResult), uint32_t(p.result));
  expect_eq(h, "CAUSE", jtag.read(kRegCause), 0);
  expect_eq(h, "STATUS.ERROR", (jtag.read(kRegStatus) >> 16) & 1, 0);
  expect_error_pair(h, false);
  expect_idle_outputs(h);
  if (h.shifts_this_run != uint64_t(spec.cfg.shift_len) * (spec.cfg.pattern_last + 2))
    h.error("shift pulses " + std::to_string(h.shifts_this_run) + " in the manufacturing run");
  return h.errors();
}

// OpenOCD

std::string cases_folder(const TestContext& t) {
  for (int n = 1; n < t.argc; ++n)
    if (!std::strncmp(t.argv[n], "+cases=", 7)) return t.argv[n] + 7;
  std::string file = __FILE__;
  size_t cut = file.rfind("/top/");
  return cut == std::string::npos ? "dv/tests/cases" : file.substr(0, cut) + "/tests/cases";
}

std::map<std::string, std::vector<std::string>> parse_openocd_log(const std::string& path) {
  std::map<std::string, std::vector<std::string>> lines;
  std::ifstream log(path);
  std::string line;
  while (std::getline(log, line)) {
    size_t at = line.find("uvl ");
    if (at == std::string::npos) continue;
    std::istringstream words(line.substr(at + 4));
    std::string key, word;
    words >> key;
    std::vector<std::string>& fields = lines[key];
    fields.clear();
    while (words >> word) fields.push_back(word);
  }
  return lines;
}

uint64_t field(Harness& h, const std::map<std::string, std::vector<std::string>>& lines,
               const std::string& key, size_t index) {
  auto found = lines.find(key);
  if (found == lines.end() || index >= found->second.size()) {
    h.error("openocd log has no field " + std::to_string(index) + " of \"uvl " + key + "\"");
    return ~0ull;
  }
  return std::strtoull(found->second[index].c_str(), nullptr, 0);
}

int test_tap_openocd(const TestContext& t) {
  TapSpec spec = make_spec(16, 2, 3, t.seed);
  Harness h(t.argc, t.argv, t.seed, spec.part);
  load_image(h, spec);
  Jtag jtag(h, 40e6);
  h.power_on_reset();
  BitbangServer server(jtag);
  if (!server.listening()) {
    h.error("cannot listen on 127.0.0.1");
    return h.errors();
  }
  std::string folder = cases_folder(t);
  std::string config = folder + "/tap_openocd.cfg", script = folder + "/tap_openocd.tcl";
  if (::access(config.c_str(), R_OK) || ::access(script.c_str(), R_OK)) {
    h.error("missing " + config + " or " + script);
    return h.errors();
  }

  // Register writes for the script: address and value pairs
  std::string writes;
  for (auto& [addr, value] : config_writes(spec)) {
    char pair[40];
    std::snprintf(pair, sizeof pair, "%s0x%03x 0x%08x", writes.empty() ? "" : " ", addr, value);
    writes += pair;
  }
  const char* log_path = "openocd.log";
  h.begin_run();
  pid_t child = fork();
  if (child < 0) {
    h.error("fork failed");
    return h.errors();
  }
  if (child == 0) {
    FILE* log = std::fopen(log_path, "w");
    if (log) {
      dup2(fileno(log), 1);
      dup2(fileno(log), 2);
    }
    setenv("UVL_BITBANG_PORT", std::to_string(server.port()).c_str(), 1);
    setenv("UVL_WRITES", writes.c_str(), 1);
    execlp("openocd", "openocd", "-f", config.c_str(), "-f", script.c_str(), (char*)nullptr);
    std::fprintf(stderr, "cannot run openocd: %s\n", std::strerror(errno));
    _exit(127);
  }
  std::string why;
  const double timeout_s = 120;
  bool served = server.serve(child, timeout_s, why);
  int status = 0;
  bool exited = false;
  for (int wait = 0; wait < 200 && !exited; ++wait) {
    if (waitpid(child, &status, WNOHANG) == child) exited = true;
    else usleep(50000);
  }
  if (!exited) {
    kill(child, SIGKILL);
    waitpid(child, &status, 0);
    h.error("openocd did not exit, killed");
  }
  std::printf("openocd: %llu commands, %llu tdo reads, %llu tck rising edges, %llu clk cycles\n",
              (unsigned long long)server.commands, (unsigned long long)server.reads,
              (unsigned long long)jtag.rising_edges, (unsigned long long)h.cycle());
  if (!served) h.error("remote_bitbang: " + why);
  if (exited && !(WIFEXITED(status) && WEXITSTATUS(status) == 0))
    h.error("openocd ended with status " + std::to_string(status) + " (see openocd.log)");

  // What OpenOCD reported, against the specification and the model
  // OpenOCD examines the chain at init and after trst_n, reading IDCODE
  // after Test-Logic-Reset each time
  std::ifstream log(log_path);
  int found = 0;
  for (std::string line; std::getline(log, line);) {
    if (line.rfind("Error", 0) == 0 || line.find("Assertion") != std::string::npos)
      h.error("openocd: " + line);
    if (line.find("uvl.tap tap/device found: 0x15542001") != std::string::npos) ++found;
  }
  expect_eq(h, "chain examinations that found IDCODE 0x15542001", found, 2);
  auto lines = parse_openocd_log(log_path);
  expect_eq(h, "IDCODE read by openocd", field(h, lines, "idcode", 0), kIdcode);
  expect_eq(h, "BYPASS of 0xa5 seen by openocd", field(h, lines, "bypass", 0), 0x4A);
  expect_eq(h, "ID read over REG_ACCESS", field(h, lines, "id", 0), kIdValue);
  expect_eq(h, "configuration writes refused", field(h, lines, "config", 0), 0);
  expect_eq(h, "START refused", field(h, lines, "start", 0), 0);
  RunPrediction p = predict(spec.cfg, spec.records, spec.part);
  bool error = p.result != kResultPass && p.result != kResultComplete;
  expect_eq(h, "model result", p.result, kResultPass);
  expect_eq(h, "RESULT read by openocd", field(h, lines, "result", 0), uint32_t(p.result));
  expect_eq(h, "CAUSE read by openocd", field(h, lines, "cause", 0), p.cause);
  expect_eq(h, "CLASS_LO read by openocd", field(h, lines, "class_lo", 0), p.class_lo);
  expect_eq(h, "SIG_LO read by openocd", field(h, lines, "sig_lo", 0), uint32_t(p.last_signature));
  expect_eq(h, "SIG_HI read by openocd", field(h, lines, "sig_hi", 0),
            uint32_t(p.last_signature >> 32));
  expect_eq(h, "STATUS.OWNER read by openocd", field(h, lines, "status", 0) & 3, 2);
  expect_error_pair(h, error);
  expect_idle_outputs(h);
  if (!h.handoff_done) h.error("reset handoff did not complete");
  return h.errors();
}

// IR scan to REG_ACCESS and one DR scan of a command, from Test-Logic-Reset
// back to Run-Test/Idle, as raw tck cycles
void queue_scans_from_reset(Jtag& jtag, uint64_t command) {
  for (bool tms : {false, true, true, false, false}) jtag.clock(tms, false);
  for (int n = 0; n < kIrLength; ++n) jtag.clock(n == kIrLength - 1, (kIrRegAccess >> n) & 1);
  for (bool tms : {true, false, true, false, false}) jtag.clock(tms, false);
  for (int n = 0; n < kRegAccessLength; ++n)
    jtag.clock(n == kRegAccessLength - 1, (command >> n) & 1);
  jtag.clock(true, false);
  jtag.clock(false, false);
  jtag.clock(false, false);
}

// Whole scans clocked while trst_n is held reach nothing: at rest they
// neither take ownership nor start a run, and in a run the TAP started an
// ABORT scanned under trst_n leaves the run to finish as the model says
int test_tap_trst_n_scans(const TestContext& t) {
  TapSpec spec = make_spec(32, 3, 4, t.seed);
  Harness h(t.argc, t.argv, t.seed, spec.part);
  load_image(h, spec);
  Jtag jtag(h);

  h.power_on_reset();
  jtag.idle(1);
  jtag.trst(true);
  queue_scans_from_reset(jtag, reg_access_command(true, kRegMode, 0x04));
  queue_scans_from_reset(jtag, reg_access_command(true, kRegCtrl, kCtrlStart));
  queue_scans_from_reset(jtag, reg_access_command(false, kRegId, 0));
  h.begin_run();
  jtag.run();
  expect_no_run(h, 400, "scans under trst_n");
  expect_eq(h, "OWNER after scans under trst_n", apb_owner(h), 0);
  expect_eq(h, "MODE after scans under trst_n", h.read(kRegMode), 0);
  jtag.trst(false);
  jtag.idle(1);
  jtag.select_reg_access();
  TapCapture cleared = jtag.scan_command(kNoopCommand);
  expect_eq(h, "first capture after trst_n, RDATA", cleared.rdata, 0);
  expect_eq(h, "first capture after trst_n, ERROR BUSY OVERRUN",
            cleared.error | cleared.busy << 1 | cleared.overrun << 2, 0);
  TapCapture first = collect_answer(h, jtag);
  expect_eq(h, "first access after trst_n reads ID", first.rdata, kIdValue);
  expect_eq(h, "first access after trst_n, ERROR", first.error, 0);
  expect_no_run(h, 200, "after trst_n");

  // A run owned by the TAP keeps going through scans under trst_n
  tap_configure(h, jtag, spec);
  h.begin_run();
  if (jtag.access(true, kRegCtrl, kCtrlStart).error) h.error("TAP START refused");
  h.wait_for([&] { return h.shifts_this_run >= 40; }, 20000, "shifts of the TAP's run");
  jtag.trst(true);
  queue_scans_from_reset(jtag, reg_access_command(true, kRegCtrl, kCtrlAbort));
  jtag.run();
  if (h.rh_req_rise_count) h.error("the run stopped during scans under trst_n");
  jtag.trst(false);
  jtag.idle(1);
  tap_wait_run_end(h, jtag, 400000);
  expect_eq(h, "OWNER after the run", jtag.read(kRegStatus) & 3, 2);
  expect_prediction(h, tap_read_log(jtag), predict(spec.cfg, spec.records, spec.part));
  expect_idle_outputs(h);
  if (!h.handoff_done) h.error("reset handoff did not complete");
  return h.errors();
}

using TestFunction = int (*)(const TestContext&);

const std::map<std::string, TestFunction>& registry() {
  static const std::map<std::string, TestFunction> tests = {
      {"tap_idcode_bypass", test_tap_idcode_bypass},
      {"tap_refusal", test_tap_refusal},
      {"tap_rst_n_held", test_tap_rst_n_held},
      {"tap_rst_n_mid_access", test_tap_rst_n_mid_access},
      {"tap_trst_mid_access", test_tap_trst_mid_access},
      {"tap_tck_stop", test_tap_tck_stop},
      {"tap_first_after_reset", test_tap_first_after_reset},
      {"tap_tck_40mhz", test_tap_tck_40mhz},
      {"tap_tck_slow", test_tap_tck_slow},
      {"tap_same_cycle_start", test_tap_same_cycle_start},
      {"tap_ownership_random", test_tap_ownership_random},
      {"tap_mfg_run", test_tap_mfg_run},
      {"tap_openocd", test_tap_openocd},
      {"tap_trst_n_scans", test_tap_trst_n_scans},
  };
  return tests;
}

}  // namespace

int run_tap_test(const std::string& name, int argc, char** argv, uint64_t seed, bool& found) {
  // A numbered variant such as tap_ownership_random_s90 runs tap_ownership_random
  auto test = registry().find(name);
  size_t cut = name.rfind("_s");
  if (test == registry().end() && cut != std::string::npos) test = registry().find(name.substr(0, cut));
  found = test != registry().end();
  if (!found) return 1;
  return test->second(TestContext{argc, argv, seed});
}

}  // namespace uvl
