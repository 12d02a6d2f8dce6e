// Run starts and resets swept across the clk and clk_b phases
#include <algorithm>
#include <cstdio>
#include <functional>
#include <string>

#include "../../sw/uvl_regs.h"
#include "Vuvl_top.h"
#include "tests.h"

namespace uvl {

namespace {

// Bad record 1, found in the prefetch at the start of the run

enum class BadWord { STAGGER7, INDEX, UNCORRECTABLE };

constexpr uint32_t kBadRecordWord0 = kRecordBase + kRecordStride;
constexpr uint64_t kDoubleBitFlip = 0x0000010000000100ull;
constexpr int kQLatencies = 6;

RunSpec bad_record_spec(uint64_t seed) {
  std::mt19937_64 rng(seed);
  RunSpec spec = basic_spec(12, 3, 3, seed);
  make_records(spec, rng);
  return spec;
}

struct PhaseRun {
  uint64_t start_edge = 0;
  uint64_t answer_edge = 0;  // edge that samples the answer of record 1 word 0
  uint64_t first_shift = 0;
  long long fault_to_rh_req = 0;
  uint64_t shifts = 0;  // shift pulses before the exit
};

// One run with START after offset idle cycles and every Q-channel port
// answering after q_latency cycles. With bad false the image is left good and
// the run is stopped at its first shift, to place window 0.
PhaseRun phase_run(const TestContext& t, const RunSpec& spec, BadWord kind, bool bad, int offset,
                   int q_latency, int& errors) {
  RunSpec run = spec;
  if (bad && kind == BadWord::STAGGER7) run.records[1].cap.stagger = 7;
  if (bad && kind == BadWord::INDEX) run.records[1].index = 0;

  Harness h(t.argc, t.argv, t.seed, faulty(run));
  load_image(h, run);
  h.otp.latency = 1;
  for (auto& q : h.qport) q.latency = q_latency;
  if (bad && kind == BadWord::UNCORRECTABLE) h.otp.data_flip[kBadRecordWord0] = kDoubleBitFlip;

  // The model scans the image as the OTP answers it
  OtpImage answered = h.otp.image;
  answered.check[kBadRecordWord0] = answered.check_bits(kBadRecordWord0);
  if (bad && kind == BadWord::UNCORRECTABLE) answered.data[kBadRecordWord0] ^= kDoubleBitFlip;
  OtpScan scan = scan_image(answered, run.cfg);

  PhaseRun seen;
  h.cycle_watch = [&] {
    if (!seen.answer_edge && h.pins().otp_rvalid && !h.otp.busy &&
        h.otp.pending_addr == kBadRecordWord0)
      seen.answer_edge = h.cycle() + 1;
  };
  h.power_on_reset();
  configure(h, run);
  h.ticks(offset);
  start(h);
  seen.start_edge = h.cycle() - 1;

  if (!bad) {
    expect_eq(h, "model cause of the good image", scan.cause, 0);
    h.wait_for([&] { return h.shifts_this_run > 0; }, 2000, "first shift of the good run");
    seen.first_shift = h.first_shift_cycle;
    h.cycle_watch = nullptr;
    errors += h.errors();
    return seen;
  }

  const uint32_t model_cause = kind == BadWord::STAGGER7 ? kCauseBadRecordField
                               : kind == BadWord::INDEX  ? kCauseRecordIndex
                                                         : kCauseOtpUncorrectable;
  expect_eq(h, "model bad record", uint64_t(scan.bad_record), 1);
  expect_eq(h, "model cause", scan.cause, model_cause);

  if (h.wait_for([&] { return h.rh_req_rise_count > 0; }, 2000, "rh_req after the bad record")) {
    if (!seen.answer_edge) {
      h.error("record 1 word 0 was never answered");
    } else {
      seen.fault_to_rh_req = (long long)h.rh_req_rise_cycle - (long long)seen.answer_edge;
      if (seen.fault_to_rh_req < 0 || seen.fault_to_rh_req > 256)
        h.error("BIST fault to rh_req not within 256 cycles");
    }
    // Taken when found, so interval 1 never starts
    const uint64_t interval_shifts =
        uint64_t(run.cfg.pattern_last + 1) * uint64_t(run.cfg.shift_len);
    if (h.shifts_this_run >= interval_shifts)
      h.error("rh_req rose only after interval 0's windows, when record 1 was used");
  }
  seen.shifts = h.shifts_this_run;
  StopExpect stop{kResultBistFault, scan.cause};
  stop.shifted = h.shifts_this_run > 0;
  stop.max_cycles = 4000;
  expect_stopped_run(h, stop);
  expect_eq(h, "reads of record 1 word 0", uint64_t(h.otp.reads_of[kBadRecordWord0]), 1);
  h.cycle_watch = nullptr;
  errors += h.errors();
  return seen;
}

// START on either clk_b phase, with the Q-channel answer latency moving
// window 0 against the prefetch of record 1. A good run of each setting
// places window 0's first shift, and the bad run must end in the BIST fault
// in every setting. The sweep must also answer record 1 word 0 seven or eight
// edges before that shift with START on each phase.
int run_bad_record_phase(const TestContext& t, BadWord kind) {
  const RunSpec spec = bad_record_spec(t.seed);
  int errors = 0;
  bool critical[2] = {false, false};
  long long worst = 0;
  for (int q_latency = 1; q_latency <= kQLatencies; ++q_latency) {
    for (int offset = 0; offset < 2; ++offset) {
      PhaseRun good = phase_run(t, spec, kind, false, offset, q_latency, errors);
      int before = errors;
      PhaseRun bad = phase_run(t, spec, kind, true, offset, q_latency, errors);
      long long lead = (long long)good.first_shift - (long long)bad.answer_edge;
      bool start_b = bad.start_edge & 1;
      std::printf("Q latency %d, START at edge %llu (%s): record 1 word 0 answered at edge %llu "
                  "(%s), %lld edges before window 0's first shift at %llu, rh_req %lld "
                  "cycles after it, %llu shifts: %s\n",
                  q_latency, (unsigned long long)bad.start_edge, start_b ? "B edge" : "other phase",
                  (unsigned long long)bad.answer_edge,
                  (bad.answer_edge & 1) ? "B edge" : "other phase", lead,
                  (unsigned long long)good.first_shift, bad.fault_to_rh_req,
                  (unsigned long long)bad.shifts,
                  errors > before ? "FAIL" : "ok");
      worst = std::max(worst, bad.fault_to_rh_req);
      if (good.start_edge != bad.start_edge) {
        std::printf("ERROR START served at different edges in the good and bad runs\n");
        ++errors;
      }
      if (lead == 7 || lead == 8) critical[start_b] = true;
    }
  }
  metric("bist_fault_to_rh_req_cycles", worst);
  for (int phase = 0; phase < 2; ++phase) {
    if (critical[phase]) continue;
    std::printf("ERROR no setting with START %s answered record 1 word 0 seven or eight edges "
                "before window 0\n",
                phase ? "on a B edge" : "on the other phase");
    ++errors;
  }
  return errors;
}

int test_reset_phase_record_stagger7(const TestContext& t) {
  return run_bad_record_phase(t, BadWord::STAGGER7);
}
int test_reset_phase_record_index(const TestContext& t) {
  return run_bad_record_phase(t, BadWord::INDEX);
}
int test_reset_phase_record_uncorrectable(const TestContext& t) {
  return run_bad_record_phase(t, BadWord::UNCORRECTABLE);
}

// First APB transfers after rst_n

// Where rst_n rises between two clk edges: in the high half right after an
// edge, in the low half after the falling edge, and in the low half just
// before the next rising edge
enum class RisePoint { HIGH, LOW, LATE };
const char* const kRiseNames[] = {"clk high", "clk low", "just before the edge"};

// Releases rst_n at point and returns base, so that edge n after the rise is
// cycle base + n. setup is called in the low half before the first edge,
// after the rise except at LATE, where it comes first.
uint64_t release_rst_n(Harness& h, RisePoint point, const std::function<void()>& setup) {
  switch (point) {
    case RisePoint::HIGH:
      h.tester = [&h](uint64_t, uint8_t) {
        h.set_rst_n(true);
        return uint8_t(h.pins().tester_si);
      };
      h.tick();
      h.tester = nullptr;
      setup();
      return h.cycle();
    case RisePoint::LOW:
      h.set_rst_n(true);
      setup();
      return h.cycle();
    case RisePoint::LATE:
    default: {
      setup();
      uint64_t base = h.cycle();
      h.tap_hook = [&h] { h.set_rst_n(true); };
      h.tick();
      h.tap_hook = nullptr;
      return base;
    }
  }
}

// The transfer started by start is driven so that its setup phase ends at
// edge setup_edge after the rise (1 or later), or with held it is already in
// its access phase. It must be served at edge max(setup_edge, 3) and complete
// one edge later, with apb_pready low until it is served.
ApbResult timed_transfer(Harness& h, RisePoint point, int setup_edge,
                         const std::function<void()>& start, const std::string& what,
                         bool held = false) {
  bool started = held;
  auto begin_if_due = [&](uint64_t base) {
    if (!started && h.cycle() + 1 == base + uint64_t(setup_edge)) {
      start();
      started = true;
    }
  };
  uint64_t base = 0;
  if (held)
    base = release_rst_n(h, point, [] {});
  else if (setup_edge == 1)
    base = release_rst_n(h, point, [&] {
      start();
      started = true;
    });
  else
    base = release_rst_n(h, point, [] {});
  const int served = setup_edge > 3 ? setup_edge : 3;
  if (h.apb_pready()) h.error(what + ": apb_pready high right after the release");

  for (int edge = int(h.cycle() - base); edge < served + 1; ++edge) {
    begin_if_due(base);
    h.tick();
    int now = int(h.cycle() - base);
    bool ready = h.apb_pready();
    if (now < served && ready) {
      h.error(what + ": apb_pready high after edge " + std::to_string(now) + " of the release");
    } else if (now == served && started && !ready) {
      h.error(what + ": apb_pready low after edge " + std::to_string(now) + ", where it is served");
    }
    if (h.apb_done() && started && now <= served) {
      h.error(what + ": completed at edge " + std::to_string(now) + ", expected " +
              std::to_string(served + 1));
      return h.apb_last();
    }
  }
  if (!h.apb_done()) {
    h.error(what + ": not completed at edge " + std::to_string(served + 1));
    h.wait_for([&] { return h.apb_done(); }, 16, "the late transfer");
  }
  if (!held)
    expect_eq(h, (what + ": wait states").c_str(), uint64_t(h.apb_last().wait_cycles),
              uint64_t(served - setup_edge));
  expect_eq(h, (what + ": PSLVERR").c_str(), h.apb_last().slverr, 0);
  return h.apb_last();
}

void reset_controller(Harness& h) {
  h.set_rst_n(false);
  h.ticks(4);
}

// Each case runs on its own harness from power-on, so that a case does not
// inherit the state that an earlier one left in the block and its checkers
int run_case(const TestContext& t, const std::string& what,
             const std::function<void(Harness&)>& body) {
  Harness h(t.argc, t.argv, t.seed, PartitionConfig{8});
  h.power_on_reset();
  body(h);
  std::printf("%s: %s\n", what.c_str(), h.errors() ? "FAIL" : "ok");
  return h.errors();
}

std::string rise_case(const char* transfer, int point, int setup_edge) {
  return std::string(transfer) + ", rst_n rising at " + kRiseNames[point] +
         ", setup phase ending at edge " + std::to_string(setup_edge);
}

// An ID read set up in each of the first four cycles after rst_n rises,
// with rst_n rising at each point of the cycle
int test_reset_phase_apb_read(const TestContext& t) {
  int errors = 0;
  for (int point = 0; point < 3; ++point) {
    for (int setup_edge = 1; setup_edge <= 4; ++setup_edge) {
      const std::string what = rise_case("ID read", point, setup_edge);
      errors += run_case(t, what, [&](Harness& h) {
        reset_controller(h);
        ApbResult read = timed_transfer(
            h, RisePoint(point), setup_edge, [&] { h.start_apb(false, kRegId, 0); }, what);
        expect_eq(h, (what + ": data").c_str(), read.rdata, UVL_ID_VALUE);

        ApbResult next = h.apb(false, kRegVersion, 0);
        expect_eq(h, (what + ": VERSION read after it").c_str(), next.rdata, UVL_VERSION_VALUE);
        expect_eq(h, (what + ": wait states of the next read").c_str(),
                  uint64_t(next.wait_cycles), 0);
      });
    }
  }
  return errors;
}

// A write set up in each of the first four cycles after rst_n rises, read
// back with no wait state. value_of gives the word for each rise point and
// setup edge, and after adds checks of its own.
int apb_write_sweep(const TestContext& t, const char* name, uint32_t addr,
                    const std::function<uint32_t(int, int)>& value_of,
                    const std::function<void(Harness&, const std::string&)>& after = nullptr) {
  int errors = 0;
  for (int point = 0; point < 3; ++point) {
    for (int setup_edge = 1; setup_edge <= 4; ++setup_edge) {
      const std::string what = rise_case((std::string(name) + " write").c_str(), point, setup_edge);
      const uint32_t value = value_of(point, setup_edge);
      errors += run_case(t, what, [&](Harness& h) {
        reset_controller(h);
        timed_transfer(
            h, RisePoint(point), setup_edge, [&] { h.start_apb(true, addr, value); }, what);

        ApbResult back = h.apb(false, addr, 0);
        expect_eq(h, (what + ": " + name + " read back").c_str(), back.rdata, value);
        expect_eq(h, (what + ": wait states of the read back").c_str(),
                  uint64_t(back.wait_cycles), 0);
        expect_eq(h, (what + ": OWNER").c_str(), h.read(kRegStatus) & 3, 1);
        if (after) after(h, what);
      });
    }
  }
  return errors;
}

int test_reset_phase_apb_write(const TestContext& t) {
  return apb_write_sweep(t, "DROOP", kRegDroop, [](int point, int setup_edge) {
    return 0x20000000u | uint32_t(0x100 + 16 * point + setup_edge);
  });
}

// A RUN write with SHIFT_LEN from 1 to 200 is legal before any run and
// starts nothing, so the block must still be idle after it
int test_reset_phase_apb_write_run(const TestContext& t) {
  auto value_of = [](int point, int setup_edge) {
    const uint32_t interval_last = uint32_t(4 * point + setup_edge);
    const uint32_t pattern_last = uint32_t(0x40 + 16 * point + setup_edge);
    const uint32_t shift_len = uint32_t(100 + 10 * point + setup_edge);
    return interval_last | pattern_last << 8 | shift_len << 16;
  };
  auto idle = [](Harness& h, const std::string& what) {
    expect_eq(h, (what + ": RUN_ACTIVE").c_str(), h.read(kRegStatus) & UVL_STATUS_RUN_ACTIVE, 0);
    expect_eq(h, (what + ": RESULT").c_str(), h.read(kRegResult), 0);
    expect_eq(h, (what + ": q_reqn").c_str(), h.q_reqn(), (1u << kNumQPorts) - 1);
    expect_eq(h, (what + ": clamp_en").c_str(), h.clamp_en(), 0);
  };
  return apb_write_sweep(t, "RUN", kRegRun, value_of, idle);
}

// rst_n asserted in the setup or the access phase of a transfer, held for one
// or four cycles and released at each point of the cycle. The held transfer
// is served at the third edge after the rise, against the registers as the
// reset left them, and the traffic after it has no wait state.
int test_reset_phase_apb_mid_transfer(const TestContext& t) {
  int errors = 0;
  for (int point = 0; point < 3; ++point) {
    for (int variant = 0; variant < 8; ++variant) {
      const bool write = variant & 1, in_access = variant & 2;
      const int hold = variant & 4 ? 4 : 1;
      const std::string what = std::string(write ? "DROOP write" : "ID read") +
                               " with rst_n from its " + (in_access ? "access" : "setup") +
                               " phase for " + std::to_string(hold) + " cycles, rising at " +
                               kRiseNames[point];
      const uint32_t value = 0x30000000u | uint32_t(0x200 + 16 * point + variant);
      errors += run_case(t, what, [&](Harness& h) {
        if (!h.write(kRegDroop, 0x10000077))
          h.error(what + ": DROOP write before the reset refused");
        ApbResult before = h.apb(false, kRegDroop, 0);
        expect_eq(h, (what + ": DROOP before the reset").c_str(), before.rdata, 0x10000077);

        if (write)
          h.start_apb(true, kRegDroop, value);
        else
          h.start_apb(false, kRegId, 0);
        if (in_access) h.tick();
        h.set_rst_n(false);
        h.ticks(hold);
        if (h.apb_done()) h.error(what + ": completed in reset");

        ApbResult held = timed_transfer(h, RisePoint(point), 1, [] {}, what, true);
        if (!write) expect_eq(h, (what + ": data").c_str(), held.rdata, UVL_ID_VALUE);
        ApbResult back = h.apb(false, kRegDroop, 0);
        expect_eq(h, (what + ": DROOP after the reset").c_str(), back.rdata,
                  write ? value : UVL_DROOP_RESET_VALUE);
        expect_eq(h, (what + ": wait states of the read back").c_str(),
                  uint64_t(back.wait_cycles), 0);
      });
    }
  }
  return errors;
}

const bool registered = register_tests({
    {"reset_phase_record_stagger7", test_reset_phase_record_stagger7},
    {"reset_phase_record_index", test_reset_phase_record_index},
    {"reset_phase_record_uncorrectable", test_reset_phase_record_uncorrectable},
    {"reset_phase_apb_read", test_reset_phase_apb_read},
    {"reset_phase_apb_write", test_reset_phase_apb_write},
    {"reset_phase_apb_write_run", test_reset_phase_apb_write_run},
    {"reset_phase_apb_mid_transfer", test_reset_phase_apb_mid_transfer},
});

}  // namespace

}  // namespace uvl
