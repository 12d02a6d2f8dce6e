// Resets of one domain with every input of the controller moving
#include <array>
#include <cstdio>
#include <string>

#include "Vuvl_top.h"
#include "tests.h"

namespace uvl {

namespace {

constexpr int kHoldCycles = 24;

// chain_si has no reset value, and in reset it holds what it had
using ChainWords = std::array<uint32_t, 2 * kChainWords>;

ChainWords chain_si_words(Harness& h) {
  ChainWords words;
  for (int n = 0; n < 2 * kChainWords; ++n) words[size_t(n)] = h.pins().chain_si[n];
  return words;
}

// Safe values of the outputs while the controller is in reset. Domain B's
// gate may still be closed at the first edge, so its clock is checked from
// the second edge on.
int unsafe_outputs(Harness& h, int edge, const ChainWords& chain_si_at_reset) {
  int wrong = 0;
  auto check = [&](bool ok, const char* what) {
    if (!ok) {
      h.error(std::string(what) + " at edge " + std::to_string(edge) + " of the reset");
      ++wrong;
    }
  };
  check(!h.scan_en(), "scan_en high");
  check(!h.clamp_en(), "clamp_en high");
  check(!h.rh_req(), "rh_req high");
  check(!h.otp_req(), "otp_req high");
  check(h.q_reqn() == (1u << kNumQPorts) - 1, "q_reqn low");
  check(!h.apb_pready(), "apb_pready high");
  check(!h.safe_err_p() && h.safe_err_n(), "error pair not (0, 1)");
  check(h.pins().tester_so == 0, "tester_so not 0");
  check(chain_si_words(h) == chain_si_at_reset, "chain_si changed");
  check(h.last_pulse_a_cycle == h.cycle(), "part_clk_a not running");
  if (edge >= 2) check(h.cycle() - h.last_pulse_b_cycle < 2, "part_clk_b not running");
  return wrong;
}

// Every input the controller could take a transfer from is driven against it
void hostile_inputs(Harness& h, std::mt19937_64& rng) {
  for (auto& q : h.qport) {
    q.acceptn = rng() & 1;
    q.deny = rng() & 1;
  }
  h.q_active = uint8_t(rng() & 3);
  h.resetctl.ack = rng() & 1;
  h.droop_warn = rng() & 1;
}

void quiet_inputs(Harness& h) {
  for (auto& q : h.qport) q = QPortModel{};
  h.q_active = 0;
  h.resetctl = ResetControllerModel{};
  h.droop_warn = false;
}

// rst_n alone in mid-run, held while the Q-channel, reset acknowledge, droop,
// tester and OTP inputs move and the OTP answers with no read asked. The
// outputs hold their safe values until the controller runs again, nothing is
// logged, and a fresh run matches the model.
int test_reset_rst_n_inputs(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(16, 2, 4, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  h.tester = [&rng](uint64_t, uint8_t) { return uint8_t(rng()); };
  h.power_on_reset();
  configure(h, spec);
  start(h);
  if (!h.wait_for([&] { return h.shifts_this_run == 70; }, 20000, "mid-run shift"))
    return h.errors();

  // Answers with a single-bit error would be counted, and ones with
  // otp_rerror set would log cause 8, if the block took them
  h.otp.stray_data = spec.records[0].seed ^ 1;
  h.otp.stray_check = secded_encode(spec.records[0].seed);
  uint64_t assert_cycle = h.cycle();
  for (int n = 0; n <= kHoldCycles + 4; ++n) h.otp.stray_at.insert(assert_cycle + uint64_t(n));

  h.set_rst_n(false);
  const ChainWords chain_si_at_reset = chain_si_words(h);
  int wrong = 0;
  for (int edge = 1; edge <= kHoldCycles; ++edge) {
    hostile_inputs(h, rng);
    h.otp.stray_error = edge & 1;
    h.tick();
    if (wrong < 4) wrong += unsafe_outputs(h, edge, chain_si_at_reset);
  }

  // The controller runs from the second edge after the release
  quiet_inputs(h);
  h.set_rst_n(true);
  h.start_apb(false, kRegOtpStatus, 0);
  h.tick();
  if (wrong < 4) unsafe_outputs(h, kHoldCycles + 1, chain_si_at_reset);
  h.wait_for([&] { return h.apb_done(); }, 20, "OTP_STATUS read right after rst_n");
  h.tester = nullptr;
  std::printf("%d unsolicited OTP answers driven\n", h.otp.strays_driven);
  if (h.otp.strays_driven < kHoldCycles) h.error("test setup: too few unsolicited OTP answers");
  expect_eq(h, "OTP_STATUS in the first access after rst_n", h.apb_last().rdata, 0);
  Log log = read_log(h);
  expect_eq(h, "RESULT after rst_n", log.result, 0);
  expect_eq(h, "CAUSE after rst_n", log.cause, 0);
  expect_eq(h, "STATUS after rst_n", log.status & 0x3FFFF, 0);
  expect_eq(h, "OTP_STATUS after rst_n", log.otp_status, 0);
  expect_eq(h, "OTP reads during rst_n", h.otp.busy, 0);
  expect_idle_outputs(h);
  expect_error_pair(h, false);

  RunPrediction p = run_and_check(h, spec, false);
  expect_eq(h, "model result", p.result, kResultPass);
  expect_eq(h, "OTP_STATUS after the new run", h.read(kRegOtpStatus), 1u << 16);
  return h.errors();
}

// trst_n and rst_b_n alone leave APB running. A write whose access phase
// meets the assertion and a read set up in the first cycle after the release
// are served with no wait state, and only rst_b_n logs a fault (the lost
// clk_b phase).
int test_reset_apb_other_domains(const TestContext& t) {
  Harness h(t.argc, t.argv, t.seed, PartitionConfig{8});
  h.power_on_reset();
  const char* const names[] = {"trst_n", "rst_b_n"};
  for (int domain = 0; domain < 2; ++domain) {
    auto set_reset = [&](bool level) {
      if (domain)
        h.set_rst_b_n(level);
      else
        h.set_trst_n(level);
    };
    const std::string name = names[domain];
    const uint32_t value = domain ? 0x00080203u : 0x00080103u;

    h.start_apb(true, kRegRun, value);
    h.tick();
    set_reset(false);
    h.wait_for([&] { return h.apb_done(); }, 4, "write across the reset");
    expect_eq(h, ("PSLVERR of the write across " + name).c_str(), h.apb_last().slverr, 0);
    expect_eq(h, ("wait states of the write across " + name).c_str(), h.apb_last().wait_cycles, 0);
    h.ticks(kHoldCycles);

    set_reset(true);
    h.start_apb(false, kRegRun, 0);
    h.wait_for([&] { return h.apb_done(); }, 4, "read after the release");
    expect_eq(h, ("RUN read in the first cycle after " + name).c_str(), h.apb_last().rdata, value);
    expect_eq(h, ("PSLVERR of the first read after " + name).c_str(), h.apb_last().slverr, 0);
    expect_eq(h, ("wait states of the first read after " + name).c_str(),
              h.apb_last().wait_cycles, 0);
    h.ticks(100);
    expect_eq(h, ("CAUSE after " + name).c_str(), h.read(kRegCause),
              domain ? kCauseClkBLost : 0);
  }
  expect_eq(h, "OWNER", h.read(kRegStatus) & 3, 1);
  return h.errors();
}

const bool registered = register_tests({
    {"reset_rst_n_inputs", test_reset_rst_n_inputs},
    {"reset_apb_other_domains", test_reset_apb_other_domains},
});

}  // namespace

}  // namespace uvl
