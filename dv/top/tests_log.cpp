// Registers, status and log during and after a run
#include <cstdio>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "tests.h"

namespace uvl {

namespace {

// A fault active in the first interval only, picked so that the model
// predicts a fail there and a pass in every later interval
bool pick_first_interval_fault(RunSpec& spec, std::mt19937_64& rng) {
  int patterns = spec.cfg.pattern_last + 1;
  for (int attempt = 0; attempt < 256; ++attempt) {
    Fault fault{Fault::Kind(rng() % 2), int(rng() % kNumChains),
                int(rng() % uint64_t(spec.cfg.shift_len)), 0, patterns - 1};
    if (bit_of(spec.records[0].mask, fault.chain)) continue;
    spec.faults = {fault};
    RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
    bool later_pass = true;
    for (size_t i = 1; i < p.interval_class.size(); ++i)
      later_pass = later_pass && p.interval_class[i] == kResultPass;
    if (p.interval_class[0] == kResultFail && later_pass) return true;
  }
  return false;
}

// The error pair is set as soon as interval 0 is classed as a fail, while
// the run goes on through the later intervals with RESULT at running
int test_error_first_fail(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int length = 16, intervals = 3, patterns = 4;
  RunSpec spec = basic_spec(length, intervals, patterns, t.seed);
  make_records(spec, rng);
  bool found = pick_first_interval_fault(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  if (!found) {
    h.error("test setup: no fault that fails interval 0 alone");
    return h.errors();
  }
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  begin(h, spec);

  // Clear until interval 0's last pattern has been unloaded
  const uint64_t compare_shifts = uint64_t((patterns + 1) * length);
  while (h.shifts_this_run < compare_shifts && h.cycle() < 100000) {
    h.tick();
    if (h.safe_err_p() || !h.safe_err_n()) {
      h.error("error pair set before interval 0 was compared");
      break;
    }
  }

  // Poll CLASS_LO until interval 0 reads fail
  uint64_t class_cycle = 0;
  for (int n = 0; n < 400 && !class_cycle; ++n)
    if (class_code(h.read(kRegClassLo), 0) == kResultFail) class_cycle = h.cycle();
  if (!class_cycle) {
    h.error("CLASS_LO never showed interval 0 as a fail");
    return h.errors();
  }
  h.ticks(2);
  std::printf("interval 0 classed as a fail by cycle %llu, after %llu of %d shifts\n",
              (unsigned long long)class_cycle, (unsigned long long)h.shifts_this_run,
              (intervals * patterns + 1) * length);
  if (h.shifts_this_run + 2 * length >= uint64_t((intervals * patterns + 1) * length))
    h.error("test setup: interval 0 classed too close to the end of the run");
  expect_error_pair(h, true);
  Log live = read_log(h);
  expect_eq(h, "RESULT during the run", result_code(live.result), kResultRunning);
  expect_eq(h, "RESULT.ERROR during the run", (live.result >> 4) & 1, 1);
  expect_eq(h, "STATUS.ERROR during the run", (live.status >> 16) & 1, 1);
  expect_eq(h, "STATUS.RUN_ACTIVE during the run", (live.status >> 2) & 1, 1);
  expect_eq(h, "CAUSE during the run", live.cause, kCauseMismatch);

  // The error stays set through the passing intervals
  while (!h.rh_req_rise_count && h.cycle() < class_cycle + 100000) {
    h.tick();
    if (!h.safe_err_p() || h.safe_err_n()) {
      h.error("error pair cleared while the run went on");
      break;
    }
  }
  h.wait_run_end(50000);
  h.ticks(16);
  expect_prediction(h, read_log(h), p);
  expect_eq(h, "model result", p.result, kResultFail);
  expect_idle_outputs(h);
  return h.errors();
}

// SIG_HI:SIG_LO read while the run goes on shows each interval's signature
// from the model in turn, starting from 0
int test_sig_each_interval(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int intervals = 5;
  RunSpec spec = basic_spec(24, intervals, 3, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  begin(h, spec);

  // A compare may land between the two halves, so a value counts only when
  // SIG_LO reads the same on both sides of SIG_HI
  std::vector<uint64_t> seen;
  while (!h.rh_req_rise_count && h.cycle() < 200000) {
    uint32_t low = h.read(kRegSigLo);
    uint32_t high = h.read(kRegSigHi);
    if (h.read(kRegSigLo) != low) continue;
    uint64_t value = uint64_t(high) << 32 | low;
    if (seen.empty() || seen.back() != value) seen.push_back(value);
  }
  h.wait_run_end(50000);
  h.ticks(16);
  Log log = read_log(h);
  expect_prediction(h, log, p);
  expect_eq(h, "model result", p.result, kResultPass);
  uint64_t final_value = uint64_t(log.sig_hi) << 32 | log.sig_lo;
  if (seen.empty() || seen.back() != final_value) seen.push_back(final_value);

  std::vector<uint64_t> expected{0};
  for (int i = 0; i < intervals; ++i) expected.push_back(p.signature[size_t(i)]);
  std::printf("%zu values of SIG_HI:SIG_LO seen during the run\n", seen.size());
  for (size_t n = 0; n < seen.size() || n < expected.size(); ++n) {
    std::string want = n < expected.size() ? std::to_string(expected[n]) : "none";
    std::string got = n < seen.size() ? std::to_string(seen[n]) : "none";
    if (want != got) {
      char text[160];
      std::snprintf(text, sizeof text, "SIG value %zu of the run: expected %s, seen %s", n,
                    want.c_str(), got.c_str());
      h.error(text);
    }
  }
  return h.errors();
}

// An OTP answer while no read is outstanding is ignored, in a run and idle
int test_otp_stray_answer(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(12, 3, 3, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  h.otp.latency = 6;

  // Half the answers carry a corrected single-bit error, the other half
  // otp_rerror, so a taken answer shows in OTP_STATUS or CAUSE
  h.otp.stray_data = 0x0000000000000002ull;
  h.otp.stray_check = secded_encode(0);
  h.power_on_reset();
  for (uint64_t n = 0; n < 60000; n += 1 + rng() % 5) h.otp.stray_at.insert(h.cycle() + n);
  h.ticks(40);
  configure(h, spec);
  start(h);
  while (!h.rh_req_rise_count && h.cycle() < 200000) {
    h.otp.stray_error = rng() & 1;
    h.tick();
  }
  h.wait_run_end(50000);
  h.ticks(16);
  std::printf("%d unsolicited OTP answers driven\n", h.otp.strays_driven);
  if (h.otp.strays_driven < 100) h.error("test setup: too few unsolicited OTP answers");
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  expect_prediction(h, read_log(h), p);
  expect_eq(h, "model result", p.result, kResultPass);
  expect_eq(h, "OTP_STATUS", h.read(kRegOtpStatus), 1u << 16);
  expect_idle_outputs(h);
  return h.errors();
}

uint32_t log_word(Harness& h, std::vector<uint32_t>& words) {
  static const uint32_t addresses[] = {kRegResult,  kRegCause,     kRegClassLo,    kRegClassHi,
                                       kRegRetries, kRegSigLo,     kRegSigHi,      kRegDiagRun,
                                       kRegDiagClean, kRegFifoStatus, kRegFifoHead};
  words.clear();
  uint32_t any = 0;
  for (uint32_t addr : addresses) {
    words.push_back(h.read(addr));
    any |= words.back();
  }
  return any;
}

// The log of a failing run with re-run entries in the fail FIFO is kept
// through requests that are not LOG_CLEAR, and LOG_CLEAR empties it all but
// OTP_STATUS
int test_log_sticky(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int length = 12, patterns = 4;
  RunSpec spec = basic_spec(length, 2, patterns, t.seed);
  spec.cfg.diag_en = true;
  spec.records.resize(2);
  for (int i = 0; i < 2; ++i) {
    spec.records[size_t(i)].index = i;
    spec.records[size_t(i)].seed = rng() | 1;
    spec.records[size_t(i)].cap = CaptureCfg{1, 1, true, 0};
  }
  make_records(spec, rng, false);
  good_diag_table(spec.cfg, spec.records, spec.part);
  place_tables(spec.records);
  bool found = false;
  for (int attempt = 0; attempt < 256 && !found; ++attempt) {
    Fault fault{Fault::Kind(rng() % 2), int(rng() % kNumChains), int(rng() % uint64_t(length)), 0,
                1 << 30};
    if (bit_of(spec.records[0].mask, fault.chain) || bit_of(spec.records[1].mask, fault.chain))
      continue;
    spec.faults = {fault};
    RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
    found = p.result == kResultFail && !p.fifo.empty() && !p.x_reached_diag;
  }
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  if (!found) {
    h.error("test setup: no fault with FIFO entries");
    return h.errors();
  }
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  load_image(h, spec);
  const uint32_t corrected_word = kRecordBase + kRecordStride + 1;
  h.otp.data_flip[corrected_word] = uint64_t(1) << 17;
  h.strict_timing = false;
  h.power_on_reset();
  configure(h, spec);
  start(h);
  h.wait_run_end(200000);
  h.ticks(16);
  Log log = read_log(h);
  expect_prediction(h, log, p);
  expect_eq(h, "DIAG_RUN", h.read(kRegDiagRun), p.diag_run);
  expect_eq(h, "FIFO_STATUS", h.read(kRegFifoStatus), fifo_status_register(p));
  uint32_t otp_status = h.read(kRegOtpStatus);
  expect_eq(h, "OTP_STATUS after the run", otp_status,
            1u << 16 | uint32_t(h.otp.reads_of[corrected_word]));

  std::vector<uint32_t> before, after;
  log_word(h, before);
  auto expect_kept = [&](const std::string& what) {
    log_word(h, after);
    for (size_t n = 0; n < before.size(); ++n)
      if (after[n] != before[n]) {
        h.error("log register " + std::to_string(n) + " changed by " + what);
        break;
      }
    expect_error_pair(h, true);
    expect_eq(h, ("OTP_STATUS after " + what).c_str(), h.read(kRegOtpStatus), otp_status);
  };

  // Requests and inputs that leave the log alone
  if (!h.write(kRegCtrl, kCtrlRelease)) h.error("RELEASE refused");
  expect_kept("RELEASE");
  if (!h.write(kRegRun, run_register(spec.cfg))) h.error("RUN write refused");
  expect_kept("a configuration write that takes ownership");
  if (h.write(kRegCtrl, kCtrlStart)) h.error("START accepted with the log not clear");
  expect_kept("a refused START");
  if (!h.write(kRegCtrl, kCtrlAbort)) h.error("ABORT with no run refused");
  expect_kept("ABORT with no run");
  h.set_trst_n(false);
  h.ticks(10);
  h.set_trst_n(true);
  h.ticks(10);
  expect_kept("trst_n");
  h.droop_warn = true;
  h.q_active = 3;
  h.ticks(300);
  h.droop_warn = false;
  h.q_active = 0;
  h.ticks(10);
  expect_kept("a droop warning and q_active with no run");

  // LOG_CLEAR empties the log, the FIFO and the error
  if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
  std::vector<uint32_t> cleared;
  if (log_word(h, cleared)) {
    for (size_t n = 0; n < cleared.size(); ++n)
      if (cleared[n]) h.error("log register " + std::to_string(n) + " not 0 after LOG_CLEAR");
  }
  expect_eq(h, "FIFO_POP after LOG_CLEAR", h.read(kRegFifoPop), 0);
  expect_eq(h, "STATUS.ERROR after LOG_CLEAR", (h.read(kRegStatus) >> 16) & 1, 0);
  expect_error_pair(h, false);
  expect_eq(h, "OTP_STATUS after LOG_CLEAR", h.read(kRegOtpStatus), otp_status);

  // rst_n clears the count
  h.set_rst_n(false);
  h.ticks(3);
  h.set_rst_n(true);
  expect_eq(h, "OTP_STATUS after rst_n", h.read(kRegOtpStatus), 0);
  return h.errors();
}

// HEADER_OK is cleared by every START: by a manufacturing START, after which
// the run reads no OTP, and by a BIST START whose header turns out bad
int test_otp_header_ok_start(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(8, 1, 2, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  RunPrediction p = run_and_check(h, spec);
  expect_eq(h, "model result", p.result, kResultPass);
  expect_eq(h, "OTP_STATUS after a BIST run", h.read(kRegOtpStatus), 1u << 16);
  if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
  expect_eq(h, "OTP_STATUS after LOG_CLEAR", h.read(kRegOtpStatus), 1u << 16);

  RunConfig mfg = spec.cfg;
  mfg.mode = 1;
  if (!h.write(kRegMode, mode_register(mfg))) h.error("MODE write refused");
  h.allowed_captures.clear();
  h.begin_run();
  int reads = h.otp.reads;
  if (!h.write(kRegCtrl, kCtrlStart)) h.error("manufacturing START refused");
  h.ticks(20);
  expect_eq(h, "OTP_STATUS after a manufacturing START", h.read(kRegOtpStatus), 0);
  h.wait_run_end(50000);
  h.ticks(16);
  expect_eq(h, "RESULT of the manufacturing run", h.read(kRegResult), kResultComplete);
  expect_eq(h, "OTP_STATUS after the manufacturing run", h.read(kRegOtpStatus), 0);
  expect_eq(h, "OTP reads of the manufacturing run", uint64_t(h.otp.reads - reads), 0);

  // A good BIST run, then one whose header has the wrong magic
  if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
  p = run_and_check(h, spec, false);
  expect_eq(h, "OTP_STATUS after the second BIST run", h.read(kRegOtpStatus), 1u << 16);
  if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
  h.otp.image.put(0, header_word(1) ^ uint64_t(1) << 40);
  start(h);
  h.wait_run_end(50000);

  // The ports accept within a few cycles, so the bad header may be found
  // before or after the last accept
  StopExpect stop{kResultBistFault, kCauseBadHeader};
  stop.rh_req_rises = h.clamp_rise_count ? 1 : 0;
  stop.shifted = false;
  Log log = expect_stopped_run(h, stop);
  expect_eq(h, "OTP_STATUS after a START with a bad header", log.otp_status, 0);
  return h.errors();
}

// STATUS read while a run goes on: ISOLATED clear outside the run and set
// while it shifts, INTERVAL and PATTERN within the configured counts, the
// interval never going back in a run without retries, and every interval shown
int test_status_during_run(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int intervals = 4, patterns = 3;
  RunSpec spec = basic_spec(24, intervals, patterns, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  expect_eq(h, "STATUS.ISOLATED before START", (h.read(kRegStatus) >> 3) & 1, 0);
  start(h);

  int last_interval = 0, reads = 0;
  uint32_t intervals_seen = 0;
  bool isolated_seen = false;
  while (!h.rh_req_rise_count && h.cycle() < 200000) {
    bool shifting_before = h.scan_en();
    uint32_t status = h.read(kRegStatus);
    ++reads;
    int interval = int(status >> 4) & 0xF, pattern = int(status >> 8) & 0xFF;
    if (interval >= intervals || pattern >= patterns) {
      h.error("STATUS shows interval " + std::to_string(interval) + " pattern " +
              std::to_string(pattern) + " outside the configured run");
      break;
    }
    if (interval < last_interval) {
      h.error("STATUS.INTERVAL went back from " + std::to_string(last_interval) + " to " +
              std::to_string(interval));
      break;
    }
    last_interval = interval;
    if (shifting_before && h.scan_en()) {
      intervals_seen |= 1u << interval;
      isolated_seen = isolated_seen || ((status >> 3) & 1);
      if (!((status >> 3) & 1)) h.error("STATUS.ISOLATED clear while the partition shifts");
    }
    expect_eq(h, "STATUS.RUN_ACTIVE during the run", (status >> 2) & 1, 1);
  }
  h.wait_run_end(50000);
  h.ticks(16);
  std::printf("%d STATUS reads, intervals seen 0x%x\n", reads, intervals_seen);
  expect_eq(h, "intervals shown while shifting", intervals_seen, (1u << intervals) - 1);
  if (!isolated_seen) h.error("STATUS.ISOLATED never set while shifting");
  expect_eq(h, "STATUS.ISOLATED after the run", (h.read(kRegStatus) >> 3) & 1, 0);
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  expect_prediction(h, read_log(h), p);
  return h.errors();
}

// The manufacturing registers: reset values, read-back, the refused
// MFG_OVR_COUNT values and unmapped holes, the run lock, and the return to
// reset values when a side takes ownership
int test_registers_mfg(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  Harness h(t.argc, t.argv, t.seed, PartitionConfig{8});
  load_image(h, RunSpec{});
  h.power_on_reset();
  std::vector<std::pair<uint32_t, uint32_t>> fields;
  for (uint32_t n = 0; n < 16; ++n) fields.push_back({kRegMfgMask + 4 * n, 0xFFFFFFFFu});
  fields.push_back({kRegMfgOvrCount, 0xFu});
  for (uint32_t e = 0; e < 8; ++e) {
    fields.push_back({kRegMfgOvrSel + 16 * e, 0x7FFFu});
    fields.push_back({kRegMfgOvrLo + 16 * e, 0xFFFFFFFFu});
    fields.push_back({kRegMfgOvrHi + 16 * e, 0xFFFFFFFFu});
  }
  for (auto& [addr, mask] : fields)
    expect_eq(h, ("reset value at " + std::to_string(addr)).c_str(), h.read(addr), 0);

  // Read-back of legal values
  std::map<uint32_t, uint32_t> written;
  for (auto& [addr, mask] : fields) {
    uint32_t value = uint32_t(rng()) & mask;
    if (addr == kRegMfgOvrCount) value = uint32_t(rng() % 9);
    if (!h.write(addr, value)) h.error("write of " + std::to_string(addr) + " refused");
    written[addr] = value;
  }
  for (auto& [addr, value] : written)
    expect_eq(h, ("read-back at " + std::to_string(addr)).c_str(), h.read(addr), value);

  // MFG_OVR_COUNT above 8 and the holes after each entry
  for (uint32_t count = 9; count < 16; ++count)
    if (!h.apb(true, kRegMfgOvrCount, count).slverr)
      h.error("MFG_OVR_COUNT " + std::to_string(count) + " accepted");
  expect_eq(h, "MFG_OVR_COUNT after refused writes", h.read(kRegMfgOvrCount),
            written[kRegMfgOvrCount]);
  for (uint32_t e = 0; e < 8; ++e) {
    uint32_t hole = 0x18C + 16 * e;
    if (!h.apb(true, hole, 1).slverr) h.error("write to " + std::to_string(hole) + " accepted");
    if (!h.apb(false, hole, 0).slverr) h.error("read of " + std::to_string(hole) + " accepted");
  }

  // Run lock: a long BIST run from the reset RUN, aborted
  RunSpec spec;
  spec.records.resize(kMaxIntervals);
  for (int i = 0; i < kMaxIntervals; ++i) {
    spec.records[size_t(i)].index = i;
    spec.records[size_t(i)].seed = rng() | 1;
  }
  load_image(h, spec);
  if (!h.write(kRegMode, 0)) h.error("MODE write refused");
  start(h);
  h.ticks(200);
  const uint32_t locked[] = {kRegMfgMask + 8, kRegMfgOvrCount, kRegMfgOvrLo + 32};
  for (uint32_t addr : locked)
    if (!h.apb(true, addr, 1).slverr)
      h.error("write to " + std::to_string(addr) + " in a run accepted");
  if (!h.write(kRegCtrl, kCtrlAbort)) h.error("ABORT refused");
  h.wait_run_end(50000);
  for (auto& [addr, value] : written)
    expect_eq(h, ("value after the run at " + std::to_string(addr)).c_str(), h.read(addr), value);

  // Taking ownership again resets every configuration register
  if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
  if (!h.write(kRegCtrl, kCtrlRelease)) h.error("RELEASE refused");
  if (!h.write(kRegDroop, 0x10000040)) h.error("DROOP write refused");
  for (auto& [addr, mask] : fields)
    expect_eq(h, ("value after ownership is taken at " + std::to_string(addr)).c_str(),
              h.read(addr), 0);
  return h.errors();
}

const bool registered = register_tests({
    {"error_first_fail", test_error_first_fail},
    {"sig_each_interval", test_sig_each_interval},
    {"otp_stray_answer", test_otp_stray_answer},
    {"log_sticky", test_log_sticky},
    {"otp_header_ok_start", test_otp_header_ok_start},
    {"status_during_run", test_status_during_run},
    {"registers_mfg", test_registers_mfg},
});

}  // namespace

}  // namespace uvl
