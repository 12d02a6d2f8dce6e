// Watchdog registers at and below their minimums, on APB and on the TAP
#include <cstdio>
#include <functional>
#include <string>

#include "tap.h"
#include "tests.h"

namespace uvl {

namespace {

struct Watchdog {
  const char* name;
  uint32_t addr;
  uint32_t minimum;
  uint32_t reset;
};

const Watchdog kWatchdogs[] = {
    {"WDOG_QCH", kRegWdogQch, 16, 4096},
    {"WDOG_OTP", kRegWdogOtp, 16, 1024},
    {"WDOG_RESET", kRegWdogReset, 16, 65535},
    {"WDOG_PROGRESS", kRegWdogProgress, 64, 4096},
};

std::string label(const Watchdog& wdog, const char* side, const char* what) {
  return std::string(side) + " " + wdog.name + " " + what;
}

// One side's writes to one watchdog, from its present value: every value
// below the minimum is refused and leaves the register as it was
void check_writes(Harness& h, const Watchdog& wdog, const char* side,
                  const std::function<bool(uint32_t, uint32_t)>& write) {
  uint32_t held = h.read(wdog.addr);
  const uint32_t below[] = {0, 1, wdog.minimum / 2, wdog.minimum - 1};
  for (uint32_t value : below) {
    if (write(wdog.addr, value))
      h.error(label(wdog, side, "write of ") + std::to_string(value) + " accepted");
    expect_eq(h, label(wdog, side, "after a refused write").c_str(), h.read(wdog.addr), held);
  }
  const uint32_t legal[] = {wdog.minimum, wdog.minimum + 1, 0xFFFF};
  for (uint32_t value : legal) {
    if (!write(wdog.addr, value))
      h.error(label(wdog, side, "write of ") + std::to_string(value) + " refused");
    expect_eq(h, label(wdog, side, "after an accepted write").c_str(), h.read(wdog.addr), value);
  }
  if (!write(wdog.addr, wdog.minimum)) h.error(label(wdog, side, "write of the minimum refused"));
  if (write(wdog.addr, wdog.minimum - 1))
    h.error(label(wdog, side, "write one below the minimum accepted"));
  expect_eq(h, label(wdog, side, "kept at the minimum").c_str(), h.read(wdog.addr), wdog.minimum);
}

int test_wdog_minimum_writes(const TestContext& t) {
  Harness h(t.argc, t.argv, t.seed, PartitionConfig{8});
  Jtag jtag(h);
  h.power_on_reset();
  jtag.idle(1);
  for (const Watchdog& wdog : kWatchdogs)
    expect_eq(h, (std::string(wdog.name) + " after reset").c_str(), h.read(wdog.addr), wdog.reset);

  // A refused write does not take ownership
  if (!h.apb(true, kRegWdogQch, 15).slverr) h.error("APB WDOG_QCH write of 15 accepted");
  expect_eq(h, "OWNER after a refused write", h.read(kRegStatus) & 3, 0);

  auto apb_write = [&](uint32_t addr, uint32_t value) { return !h.apb(true, addr, value).slverr; };
  for (const Watchdog& wdog : kWatchdogs) check_writes(h, wdog, "APB", apb_write);
  expect_eq(h, "OWNER after the APB writes", h.read(kRegStatus) & 3, 1);
  if (!h.write(kRegCtrl, kCtrlRelease)) h.error("APB RELEASE refused");

  // The TAP's refused writes leave APB's values and no owner. Its first
  // accepted write takes ownership and returns the rest to their reset values.
  auto tap_write = [&](uint32_t addr, uint32_t value) {
    return !jtag.access(true, addr, value).error;
  };
  for (const Watchdog& wdog : kWatchdogs) {
    if (tap_write(wdog.addr, wdog.minimum - 1))
      h.error(label(wdog, "TAP", "write one below the minimum accepted while unowned"));
    expect_eq(h, label(wdog, "TAP", "after the refused write").c_str(), jtag.read(wdog.addr),
              wdog.minimum);
  }
  expect_eq(h, "OWNER after refused TAP writes", h.read(kRegStatus) & 3, 0);
  if (!tap_write(kRegWdogOtp, 20)) h.error("TAP WDOG_OTP write of 20 refused");
  expect_eq(h, "OWNER after the TAP write", h.read(kRegStatus) & 3, 2);
  expect_eq(h, "WDOG_QCH once the TAP owns", h.read(kRegWdogQch), 4096);
  expect_eq(h, "WDOG_OTP written by the TAP", jtag.read(kRegWdogOtp), 20);
  for (const Watchdog& wdog : kWatchdogs) check_writes(h, wdog, "TAP", tap_write);

  // The TAP's ERROR of a refused write
  TapCapture refused = jtag.access(true, kRegWdogProgress, 63);
  expect_eq(h, "TAP ERROR of WDOG_PROGRESS 63", refused.error, 1);
  expect_eq(h, "TAP RDATA of the refused write", refused.rdata, 0);
  return h.errors();
}

const bool registered = register_tests({
    {"wdog_minimum_writes", test_wdog_minimum_writes},
});

}  // namespace

}  // namespace uvl
