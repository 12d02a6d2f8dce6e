// Top-level tests of manufacturing mode
#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>

#include "Vuvl_top.h"
#include "harness.h"
#include "tester.h"
#include "tests.h"

namespace uvl {

namespace {

struct TestContext {
  int argc;
  char** argv;
  uint64_t seed;
};

constexpr uint32_t kRegDiagRun = 0x060;
constexpr uint32_t kModeManufacturing = 1;

void metric(const char* name, long long value) { std::printf("metric %s %lld\n", name, value); }

void expect_eq(Harness& h, const std::string& what, uint64_t seen, uint64_t expected) {
  if (seen == expected) return;
  char text[240];
  std::snprintf(text, sizeof text, "%s: expected 0x%llx, seen 0x%llx", what.c_str(), (unsigned long long)expected,
                (unsigned long long)seen);
  h.error(text);
}

uint32_t capture_register(const CaptureCfg& cap) {
  return uint32_t(cap.pulses_a - 1) | uint32_t(cap.pulses_b - 1) << 2 | uint32_t(cap.b_first) << 4 |
         uint32_t(cap.stagger) << 5;
}

// One manufacturing run: configuration, X map, masks, cubes and their streams
struct MfgSpec {
  RunConfig cfg;
  PartitionConfig part;  // fault-free, with its X sources
  std::vector<Fault> faults;
  MfgConfig mfg;
  std::vector<TestCube> cubes;
  MfgSolution solution;
  uint32_t mode_register = kModeManufacturing;

  int patterns() const { return (cfg.interval_last + 1) * (cfg.pattern_last + 1); }
  PartitionConfig faulty() const {
    PartitionConfig config = part;
    config.faults = faults;
    return config;
  }
};

MfgSpec basic_spec(int length, int intervals, int patterns, uint64_t seed) {
  MfgSpec spec;
  spec.cfg.mode = 1;
  spec.cfg.shift_len = length;
  spec.cfg.interval_last = intervals - 1;
  spec.cfg.pattern_last = patterns - 1;
  spec.cfg.x_seed = seed;
  spec.part.length = length;
  spec.part.logic_seed = seed * 613 + 11;
  return spec;
}

// Random cubes on every pattern, then the streams
void make_streams(MfgSpec& spec, std::mt19937_64& rng, int care_bits) {
  if (spec.cubes.empty()) spec.cubes.resize(static_cast<size_t>(spec.patterns()));
  for (auto& cube : spec.cubes) {
    if (cube.bits.empty()) cube = random_cube(spec.cfg.shift_len, care_bits, rng);
  }
  spec.solution = solve_compressed(spec.cfg, spec.cubes, rng());
}

// Base mask over every chain that unloads an X in any pattern
void mask_x_chains(MfgSpec& spec) {
  const auto prediction = predict_manufacturing(spec.cfg, MfgConfig{}, spec.part, spec.solution.tester_si);
  spec.mfg.mask = Bits512{};
  for (const Bits512& chains : prediction.x_chains)
    for (int n = 0; n < kChainWords; ++n) spec.mfg.mask[n] |= chains[n];
}

void configure(Harness& h, const MfgSpec& spec) {
  if (!h.write(kRegMode, spec.mode_register)) h.error("MODE write refused");
  if (!h.write(kRegRun, run_register(spec.cfg))) h.error("RUN write refused");
  if (!h.write(kRegCapture, capture_register(spec.cfg.mfg_capture))) h.error("CAPTURE write refused");
  for (const auto& write : mfg_register_writes(spec.mfg)) {
    if (!h.write(write.first, write.second)) h.error("MFG register write refused at " + std::to_string(write.first));
  }
}

struct Log {
  uint32_t result, cause, class_lo, class_hi, retries, sig_lo, sig_hi, otp_status, status, diag_run;
};

Log read_mfg_log(Harness& h) {
  Log log;
  log.result = h.read(kRegResult);
  log.cause = h.read(kRegCause);
  log.class_lo = h.read(kRegClassLo);
  log.class_hi = h.read(kRegClassHi);
  log.retries = h.read(kRegRetries);
  log.sig_lo = h.read(kRegSigLo);
  log.sig_hi = h.read(kRegSigHi);
  log.otp_status = h.read(kRegOtpStatus);
  log.status = h.read(kRegStatus);
  log.diag_run = h.read(kRegDiagRun);
  return log;
}

// A complete manufacturing run: nothing but RESULT complete, no error
void expect_complete_log(Harness& h, const Log& log) {
  expect_eq(h, "RESULT", result_code(log.result), kResultComplete);
  expect_eq(h, "RESULT.ERROR", (log.result >> 4) & 1, 0);
  expect_eq(h, "CAUSE", log.cause, 0);
  expect_eq(h, "CLASS_LO", log.class_lo, 0);
  expect_eq(h, "CLASS_HI", log.class_hi, 0);
  expect_eq(h, "RETRIES", log.retries, 0);
  expect_eq(h, "SIG_LO", log.sig_lo, 0);
  expect_eq(h, "SIG_HI", log.sig_hi, 0);
  expect_eq(h, "OTP_STATUS.HEADER_OK", (log.otp_status >> 16) & 1, 0);
  expect_eq(h, "STATUS.ERROR", (log.status >> 16) & 1, 0);
  expect_eq(h, "DIAG_RUN", log.diag_run, 0);
  expect_error_pair(h, false);
  expect_eq(h, "OTP reads in manufacturing mode", uint64_t(h.otp.reads), 0);
}

// Capture windows against the manufacturing-mode rules: the configured
// pulses, and the next shift a multiple of 4 edges after the last one
void expect_capture_windows(Harness& h, const MfgSpec& spec, size_t windows) {
  const auto schedule = capture_schedule(spec.cfg.mfg_capture, kScanEnK);
  const int distance = capture_distance(spec.cfg.mfg_capture, 1, kScanEnK);
  expect_eq(h, "capture windows", h.windows.size(), windows);
  for (size_t w = 0; w < h.windows.size(); ++w) {
    const CaptureWindow& window = h.windows[w];
    bool same = window.pulses.size() == schedule.size();
    for (size_t n = 0; same && n < schedule.size(); ++n)
      same = window.pulses[n].offset == schedule[n].offset && window.pulses[n].pulse_a == schedule[n].pulse_a &&
             window.pulses[n].pulse_b == schedule[n].pulse_b;
    if (!same) h.error("capture window " + std::to_string(w) + " pulses differ from the CAPTURE setting");
    if (window.next_shift_offset != distance)
      h.error("capture window " + std::to_string(w) + " next shift " + std::to_string(window.next_shift_offset) +
              " edges after the last, expected " + std::to_string(distance));
  }
}

// Runs the block with the tester attached and checks each window's care bits
// in the partition model after its last shift. Returns the tester.
struct MfgRun {
  std::unique_ptr<Tester> tester;
  ManufacturingPrediction prediction;
  int care_bits_checked = 0;
  int care_bits_wrong = 0;
};

MfgRun run_manufacturing(Harness& h, const MfgSpec& spec, bool power_on = true,
                         const std::function<void()>& each_edge = nullptr) {
  MfgRun run;
  run.prediction = predict_manufacturing(spec.cfg, spec.mfg, spec.faulty(), spec.solution.tester_si);
  run.tester = std::make_unique<Tester>(run.prediction, spec.solution.tester_si);
  Tester* tester = run.tester.get();
  h.tester = [tester](uint64_t cycle, uint8_t so) { return tester->edge(cycle, so); };
  h.allowed_captures.clear();

  if (power_on) h.power_on_reset();
  configure(h, spec);
  h.begin_run();
  if (!h.write(kRegCtrl, kCtrlStart)) h.error("START refused");

  const int length = spec.cfg.shift_len;
  const uint64_t total = uint64_t(spec.patterns());
  uint64_t checked_windows = 0;
  // The frame's length plus room for entry and exit. A run that has handed
  // off and still has slots to strobe stops 2,000 cycles after rh_req.
  const uint64_t deadline = h.cycle() + 4 * run.prediction.tester_so.size() + 20000;
  while (h.cycle() < deadline && !(h.rh_req_rise_count && h.handoff_done &&
                                   (tester->finished() || h.cycle() > h.rh_req_rise_cycle + 2000))) {
    h.tick();
    if (each_edge) each_edge();
    // The last shift of window w has just happened, its capture is at least three edges away
    if (checked_windows < total && h.shifts_this_run == (checked_windows + 1) * uint64_t(length)) {
      for (const CareBit& bit : spec.solution.encoded[checked_windows].bits) {
        run.care_bits_checked++;
        if (h.part.flop(bit.chain, bit.flop) != bit.value) {
          if (run.care_bits_wrong++ < 10)
            h.error("pattern " + std::to_string(checked_windows) + " care bit chain " + std::to_string(bit.chain) +
                    " flop " + std::to_string(bit.flop) + " not loaded");
        }
      }
      checked_windows++;
    }
  }
  if (h.cycle() >= deadline) h.error("watchdog: manufacturing run did not reach its handoff");
  if (!tester->finished()) h.error("tester strobed " + std::to_string(tester->strobed()) + " of " +
                                   std::to_string(run.prediction.tester_so.size() + 8) + " slots");
  h.wait_run_end(100000);
  h.ticks(16);
  h.tester = nullptr;

  std::printf("%s\n", tester->report().c_str());
  if (!tester->aligned()) h.error("tester never saw the sync word");
  if (!tester->mismatches().empty()) h.error("tester_so mismatches, see the tester report");
  if (tester->off_grid_changes()) h.error(std::to_string(tester->off_grid_changes()) + " tester_so changes off the slot grid");
  if (tester->stray_edges()) h.error(std::to_string(tester->stray_edges()) + " edges with tester_so not 0 before the sync");
  // Shift slot n shifts at E_n of the tester's grid
  if (tester->aligned() && h.shifts_this_run) {
    int last_shift = 0;
    for (size_t slot = 0; slot < run.prediction.slot_kind.size(); ++slot)
      if (run.prediction.slot_kind[slot] == kSlotShift) last_shift = int(slot);
    expect_eq(h, "first shift edge against the tester's E_16", h.first_shift_cycle,
              tester->slot_edge(run.prediction.first_shift_slot));
    expect_eq(h, "last shift edge against the tester's grid", h.last_shift_cycle, tester->slot_edge(last_shift));
  }
  if (checked_windows != total) h.error("care bits checked in " + std::to_string(checked_windows) + " of " +
                                        std::to_string(total) + " windows");
  return run;
}

// Fault-free compressed run with X sources masked by MFG_MASK
int run_compressed(const TestContext& t, int length, int intervals, int patterns, int care_bits, int x_sources,
                   int fault_cubes) {
  std::mt19937_64 rng(t.seed);
  MfgSpec spec = basic_spec(length, intervals, patterns, t.seed);
  for (int n = 0; n < x_sources; ++n) {
    int first = int(rng() % uint64_t(spec.patterns()));
    spec.part.xs.push_back(XSource{int(rng() % kNumChains), int(rng() % uint64_t(length)), first,
                                   first + int(rng() % 8)});
  }

  // Cubes for stuck-at faults in domain A, one per chosen pattern
  spec.cubes.resize(size_t(spec.patterns()));
  int targeted = 0;
  for (int n = 0; n < 4 * fault_cubes && targeted < fault_cubes; ++n) {
    Fault fault{rng() & 1 ? Fault::STUCK1 : Fault::STUCK0, int(rng() % 256), int(rng() % uint64_t(length)), 0, 1 << 30};
    TestCube cube = fault_cube(spec.part, fault, rng);
    if (cube.bits.empty()) continue;
    size_t pattern = size_t(rng() % uint64_t(spec.patterns()));
    if (!spec.cubes[pattern].bits.empty()) continue;
    spec.cubes[pattern] = cube;
    ++targeted;
  }
  make_streams(spec, rng, care_bits);
  mask_x_chains(spec);

  Harness h(t.argc, t.argv, t.seed, spec.faulty());
  std::printf("L %d, %d patterns, %d equations, %zu cubes not encodable, %d fault cubes\n", length, spec.patterns(),
              spec.solution.equations, spec.solution.unencodable.size(), targeted);
  for (int pattern : spec.solution.unencodable) std::printf("cube of pattern %d cannot be encoded, dropped\n", pattern);
  if (spec.solution.unencodable.size() * 4 > size_t(spec.patterns())) h.error("more than a quarter of the cubes dropped");
  if (!uvl::cube_misses(spec.cfg, spec.solution.encoded, spec.solution.tester_si).empty())
    h.error("model streams miss care bits");

  MfgRun run = run_manufacturing(h, spec);
  if (run.prediction.x_reached_outputs) h.error("test setup lets an X reach tester_so");
  std::printf("care bits checked in the partition %d, wrong %d\n", run.care_bits_checked, run.care_bits_wrong);
  expect_complete_log(h, read_mfg_log(h));
  expect_idle_outputs(h);
  expect_capture_windows(h, spec, size_t(spec.patterns()));
  expect_eq(h, "shift pulses", h.shifts_this_run, uint64_t(spec.patterns() + 1) * uint64_t(length));
  if (!h.handoff_done) h.error("reset handoff did not complete");
  return h.errors();
}

// Tests

int test_mfg_compressed_l200(const TestContext& t) { return run_compressed(t, 200, 1, 64, 40, 6, 8); }

int test_mfg_compressed_short(const TestContext& t) { return run_compressed(t, 8, 2, 40, 12, 4, 8); }

// A stuck-at fault targeted by its cube shows in the slot the model predicts
int test_mfg_fault(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  MfgSpec spec = basic_spec(16, 1, 16, t.seed);
  const int target = 6;
  Fault fault{};
  std::set<int> predicted;
  int target_slot = -1;
  ManufacturingPrediction good;
  for (int attempt = 0; attempt < 50 && target_slot < 0; ++attempt) {
    fault = Fault{rng() & 1 ? Fault::STUCK1 : Fault::STUCK0, int(rng() % 256), int(rng() % 16), 0, 1 << 30};
    spec.cubes.assign(size_t(spec.patterns()), TestCube{});
    spec.cubes[target] = fault_cube(spec.part, fault, rng);
    if (spec.cubes[target].bits.empty()) continue;
    make_streams(spec, rng, 10);
    if (spec.solution.encoded[target].bits.empty()) continue;
    spec.faults = {fault};
    good = predict_manufacturing(spec.cfg, spec.mfg, spec.part, spec.solution.tester_si);
    const auto bad = predict_manufacturing(spec.cfg, spec.mfg, spec.faulty(), spec.solution.tester_si);
    predicted.clear();
    for (size_t slot = 0; slot < good.tester_so.size(); ++slot)
      if (good.tester_so[slot] != bad.tester_so[slot]) predicted.insert(int(slot));
    const int slot = good.frame.shift_slot(target + 1, 15 - fault.flop) + kTesterLatencySlots;
    if (predicted.count(slot)) target_slot = slot;
  }
  Harness h(t.argc, t.argv, t.seed, spec.faulty());
  if (target_slot < 0) {
    h.error("test setup: no fault found whose cube shows in its slot");
    return h.errors();
  }
  std::printf("fault %s chain %d flop %d, targeted slot %d, model predicts %zu differing slots\n",
              fault.kind == Fault::STUCK0 ? "stuck-at-0" : "stuck-at-1", fault.chain, fault.flop, target_slot,
              predicted.size());

  MfgRun run = run_manufacturing(h, spec);

  // Against the fault-free expectation the block must differ in exactly the predicted slots
  std::set<int> differing;
  const auto& seen = run.tester->seen();
  for (size_t slot = 0; slot < good.tester_so.size(); ++slot)
    if (seen[slot] >= 0 && uint8_t(seen[slot]) != good.tester_so[slot]) differing.insert(int(slot));
  if (differing != predicted) h.error("slots differing from the fault-free outputs are not the predicted ones");
  if (differing.count(target_slot)) std::printf("mismatch seen in the targeted slot %d\n", target_slot);
  expect_complete_log(h, read_mfg_log(h));
  return h.errors();
}

// An X that no mask covers is predicted as X, skipped by the tester and reported
int test_mfg_x_unmasked(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  MfgSpec spec = basic_spec(12, 1, 10, t.seed);
  spec.cfg.mfg_capture = CaptureCfg{1, 1, true, 0};  // both domains on one edge, so an X stays in its flop
  spec.part.xs = {{100, 3, 2, 4}, {401, 7, 5, 5}};
  make_streams(spec, rng, 10);
  mask_x_chains(spec);
  set_bit(spec.mfg.mask, 401, false);
  Harness h(t.argc, t.argv, t.seed, spec.faulty());
  MfgRun run = run_manufacturing(h, spec);

  const auto& x_slots = run.prediction.x_slots;
  const int expected_slot = run.prediction.frame.shift_slot(6, 11 - 7) + kTesterLatencySlots;
  std::printf("X from chain 401 predicted in %zu slot(s):", x_slots.size());
  for (int slot : x_slots) std::printf(" %d (bits 0x%02x)", slot, run.prediction.tester_so_x[size_t(slot)]);
  std::printf("\n");
  if (x_slots != std::vector<int>{expected_slot}) h.error("X predicted in other slots than chain 401's unload");
  if (run.tester->x_slots_skipped() != x_slots) h.error("tester skipped other slots than the predicted X");
  std::printf("unmasked X: tester skipped %d bits, they carry no prediction\n", run.tester->x_bits_skipped());
  expect_complete_log(h, read_mfg_log(h));
  return h.errors();
}

// Overrides from MFG_OVR cover an X in one pattern, the higher entry winning
int test_mfg_override(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  MfgSpec spec = basic_spec(12, 2, 6, t.seed);
  spec.cfg.mfg_capture = CaptureCfg{1, 1, true, 0};
  const int pattern = 8, chain = 330;
  for (int flop = 0; flop < 12; ++flop) spec.part.xs.push_back(XSource{chain, flop, pattern, pattern});
  make_streams(spec, rng, 10);
  const uint64_t open = rng() & ~(uint64_t(1) << (chain % 64));
  spec.mfg.overrides = {{pattern, chain / 64, open}, {3, 2, rng()}, {pattern, chain / 64, open | (uint64_t(1) << (chain % 64))}};
  Harness h(t.argc, t.argv, t.seed, spec.faulty());

  MfgConfig lower_wins = spec.mfg;
  lower_wins.overrides.pop_back();
  const auto without = predict_manufacturing(spec.cfg, lower_wins, spec.part, spec.solution.tester_si);
  if (!without.x_reached_outputs) h.error("test setup: the X would not reach tester_so without the override");

  MfgRun run = run_manufacturing(h, spec);
  if (run.prediction.x_reached_outputs) h.error("override does not cover the X in the model");
  expect_eq(h, "X bits skipped", uint64_t(run.tester->x_bits_skipped()), 0);
  expect_complete_log(h, read_mfg_log(h));
  return h.errors();
}

// A fault-free run ends complete with the error clear
int test_mfg_complete(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  MfgSpec spec = basic_spec(10, 3, 5, t.seed);
  spec.cfg.mfg_capture = CaptureCfg{2, 3, false, 4};
  // DIAG_EN, STOP_ON_FAIL and RETRY_LIMIT 3 have no effect in this mode
  spec.mode_register = kModeManufacturing | 1u << 1 | 1u << 2 | 3u << 4;
  make_streams(spec, rng, 8);
  Harness h(t.argc, t.argv, t.seed, spec.faulty());
  run_manufacturing(h, spec);
  Log log = read_mfg_log(h);
  expect_complete_log(h, log);
  expect_idle_outputs(h);
  if (!h.handoff_done) h.error("reset handoff did not complete");
  return h.errors();
}

// Runs a manufacturing spec up to a point, then applies an abort or droop
enum class Place { SYNC, WARMUP, SHIFT, LAUNCH_CAPTURE };

int run_stop(const TestContext& t, Place where, bool droop) {
  std::mt19937_64 rng(t.seed);
  MfgSpec spec = basic_spec(20, 1, 8, t.seed);
  spec.cfg.mfg_capture = CaptureCfg{4, 4, true, 6};  // B launches at 4, both capture from 10
  make_streams(spec, rng, 8);
  Harness h(t.argc, t.argv, t.seed, spec.faulty());
  auto prediction = predict_manufacturing(spec.cfg, spec.mfg, spec.part, spec.solution.tester_si);
  Tester tester(prediction, spec.solution.tester_si);
  h.tester = [&tester](uint64_t cycle, uint8_t so) { return tester.edge(cycle, so); };

  h.power_on_reset();
  configure(h, spec);
  h.begin_run();
  if (!h.write(kRegCtrl, kCtrlStart)) h.error("START refused");

  bool ok = true;
  switch (where) {
    case Place::SYNC:
      ok = h.wait_for([&] { return tester.aligned() && h.cycle() >= tester.slot_edge(3); }, 20000, "sync slot 3");
      break;
    case Place::WARMUP:
      ok = h.wait_for([&] { return tester.aligned() && h.cycle() >= tester.slot_edge(kSyncSlots + 3); }, 20000,
                      "warm-up slot 11");
      break;
    case Place::SHIFT:
      ok = h.wait_for([&] { return h.shifts_this_run == 70; }, 20000, "mid-window shift");
      break;
    case Place::LAUNCH_CAPTURE:
      ok = h.wait_for([&] { return h.windows.size() >= 3 && h.capture_open; }, 20000, "launch pulse");
      break;
  }
  if (!ok) return h.errors();

  const size_t pulses_before = h.capture_open ? h.windows.back().pulses.size() : 0;
  const uint64_t shifts_before = h.shifts_this_run;
  const uint64_t stop_start = h.cycle();
  uint64_t stop_cycle = stop_start;
  if (droop) {
    h.droop_warn = true;
  } else {
    ApbResult abort = h.apb(true, kRegCtrl, kCtrlAbort);
    stop_cycle = h.cycle();
    if (abort.slverr) h.error("ABORT refused");
  }
  const bool before_shifts = where == Place::SYNC || where == Place::WARMUP;
  if (where == Place::SYNC && (shifts_before != 0 || stop_cycle >= tester.slot_edge(kSyncSlots)))
    h.error("stop did not land in the sync slots");
  if (where == Place::WARMUP && (shifts_before != 0 || stop_start < tester.slot_edge(kSyncSlots) ||
                                 stop_cycle >= tester.slot_edge(kFirstShiftSlot)))
    h.error("stop did not land in the warm-up slots");
  if (where == Place::LAUNCH_CAPTURE && (pulses_before != 1 || h.windows.back().pulses.size() > 2))
    h.error("abort did not land between the launch and capture pulses");

  h.wait_for([&] { return h.rh_req_rise_count > 0; }, 1000, "rh_req after the stop");
  const long long cycles = (long long)(h.rh_req_rise_cycle - stop_cycle);
  std::printf("%s in slot %lld, to rh_req %lld cycles\n", droop ? "droop warning" : "abort",
              (long long)(stop_start - tester.slot_edge(0)) / 4, cycles);
  metric(droop ? "mfg_droop_to_rh_req_cycles" : "abort_to_rh_req_cycles", cycles);
  if (cycles > 256) h.error("stop to rh_req over 256 cycles");
  if (droop && h.shifts_this_run > shifts_before + 2) h.error("shifting went on after the droop warning");
  if (before_shifts && h.shifts_this_run != 0)
    h.error(std::to_string(h.shifts_this_run) + " shifts after a stop before the first shift slot");
  h.wait_run_end(100000);
  h.droop_warn = false;
  h.ticks(16);
  h.tester = nullptr;

  StopExpect stop{kResultAborted, droop ? kCauseDroop : kCauseAbort};
  stop.shifted = !before_shifts;
  stop.max_cycles = 100000;
  expect_stopped_run(h, stop);

  // Every slot strobed before the stop matched
  if (!tester.aligned()) h.error("tester never saw the sync sequence");
  if (tester.stray_edges()) h.error("tester_so not 0 before the sync");
  for (const auto& mismatch : tester.mismatches()) {
    if (tester.slot_edge(mismatch.slot) + 4 < stop_start) {
      h.error("tester_so mismatch before the stop\n" + tester.report());
      break;
    }
  }
  return h.errors();
}

int test_mfg_droop(const TestContext& t) { return run_stop(t, Place::SHIFT, true); }
int test_mfg_droop_sync(const TestContext& t) { return run_stop(t, Place::SYNC, true); }
int test_mfg_droop_warmup(const TestContext& t) { return run_stop(t, Place::WARMUP, true); }
int test_mfg_abort_sync(const TestContext& t) { return run_stop(t, Place::SYNC, false); }
int test_mfg_abort_warmup(const TestContext& t) { return run_stop(t, Place::WARMUP, false); }
int test_mfg_abort_shift(const TestContext& t) { return run_stop(t, Place::SHIFT, false); }
int test_mfg_abort_launch_capture(const TestContext& t) { return run_stop(t, Place::LAUNCH_CAPTURE, false); }

// Every legal capture setting keeps tester_so on the tester's grid
int test_mfg_capture_sweep(const TestContext& t) {
  std::vector<CaptureCfg> settings;
  for (int a = 1; a <= 4; ++a)
    for (int b = 1; b <= 4; ++b)
      for (int order = 0; order < 2; ++order)
        for (int stagger = 0; stagger <= 6; ++stagger) settings.push_back(CaptureCfg{a, b, bool(order), stagger});

  std::mt19937_64 rng(t.seed);
  MfgSpec first = basic_spec(3, 1, 3, t.seed);
  Harness h(t.argc, t.argv, t.seed, first.faulty());
  h.power_on_reset();
  int worst = -1;
  int grid_failures = 0, log_failures = 0;
  for (size_t n = 0; n < settings.size(); ++n) {
    MfgSpec spec = first;
    spec.cfg.mfg_capture = settings[n];
    spec.cubes.clear();
    make_streams(spec, rng, 6);
    if (n > 0 && !h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");

    // Slot grid: tester outputs, shift edges and capture windows
    const int before = h.errors();
    MfgRun run = run_manufacturing(h, spec, false);
    expect_capture_windows(h, spec, size_t(spec.patterns()));
    for (const CaptureWindow& window : h.windows) worst = std::max(worst, window.next_shift_offset - 4);
    const bool grid_ok = h.errors() == before;

    const int before_log = h.errors();
    expect_complete_log(h, read_mfg_log(h));
    const bool log_ok = h.errors() == before_log;

    grid_failures += !grid_ok;
    log_failures += !log_ok;
    if (!grid_ok || !log_ok)
      std::printf("capture setting A %d B %d b_first %d stagger %d:%s%s\n", settings[n].pulses_a, settings[n].pulses_b,
                  int(settings[n].b_first), settings[n].stagger, grid_ok ? "" : " off the grid",
                  log_ok ? "" : " log not complete");

    // A block that misses the grid in every setting would take long to sweep
    if (grid_failures >= 3) {
      h.error("sweep stopped after 3 settings off the grid, " + std::to_string(settings.size() - n - 1) + " not run");
      break;
    }
  }
  std::printf("capture settings: %d off the grid, %d with a log other than complete, of %zu\n", grid_failures,
              log_failures, settings.size());
  const int failing = grid_failures;
  std::printf("%d of %zu capture settings off the grid, worst overhead %d cycles\n", failing, settings.size(), worst);
  metric("mfg_capture_overhead_worst_cycles", worst);
  if (worst > 16) h.error("manufacturing capture overhead over 16 cycles");
  return h.errors();
}

// Resets of one domain in the middle of a manufacturing run

// chain_si has no reset value, and in reset it holds what it had
std::array<uint32_t, 2 * kChainWords> mfg_chain_si_words(Harness& h) {
  std::array<uint32_t, 2 * kChainWords> words;
  for (int n = 0; n < 2 * kChainWords; ++n) words[size_t(n)] = h.pins().chain_si[n];
  return words;
}

// Slots strobed before the given edge matched the model
void expect_strobes_before(Harness& h, const Tester& tester, uint64_t edge) {
  for (const auto& mismatch : tester.mismatches())
    if (tester.slot_edge(mismatch.slot) + 4 < edge) {
      h.error("tester_so mismatch before the reset\n" + tester.report());
      return;
    }
  if (!tester.aligned()) h.error("tester never saw the sync sequence");
}

enum class MfgReset { RST_N, RST_B_N };

// rst_n drops the run: tester_so goes to 0 at once, chain_si holds, and both stay so,
// and the next run from the first cycle after the release reproduces the
// model's tester outputs. rst_b_n loses the clk_b phase: a BIST fault with
// cause 17 through the normal exit.
int run_mfg_reset(const TestContext& t, MfgReset which) {
  std::mt19937_64 rng(t.seed);
  MfgSpec spec = basic_spec(20, 1, 8, t.seed);
  spec.cfg.mfg_capture = CaptureCfg{2, 3, false, 2};
  make_streams(spec, rng, 8);
  Harness h(t.argc, t.argv, t.seed, spec.faulty());
  auto prediction = predict_manufacturing(spec.cfg, spec.mfg, spec.part, spec.solution.tester_si);
  Tester tester(prediction, spec.solution.tester_si);
  h.tester = [&tester](uint64_t cycle, uint8_t so) { return tester.edge(cycle, so); };
  h.power_on_reset();
  configure(h, spec);
  h.begin_run();
  if (!h.write(kRegCtrl, kCtrlStart)) h.error("START refused");
  if (!h.wait_for([&] { return h.shifts_this_run == 70; }, 20000, "mid-window shift")) return h.errors();
  const uint64_t reset_edge = h.cycle() + 1;

  if (which == MfgReset::RST_B_N) {
    h.set_rst_b_n(false);
    h.ticks(6);
    h.set_rst_b_n(true);
    if (h.wait_for([&] { return h.rh_req_rise_count > 0; }, 1000, "rh_req after a lost clk_b phase")) {
      const long long cycles = (long long)(h.rh_req_rise_cycle - reset_edge);
      std::printf("rst_b_n to rh_req %lld cycles\n", cycles);
      if (cycles > 256) h.error("lost clk_b phase to rh_req over 256 cycles");
    }
    h.wait_run_end(100000);
    h.ticks(16);
    h.tester = nullptr;
    StopExpect stop{kResultBistFault, kCauseClkBLost, kCauseClkBLost};
    expect_stopped_run(h, stop);
    expect_strobes_before(h, tester, reset_edge);
    return h.errors();
  }

  h.set_rst_n(false);
  const auto chain_si_at_reset = mfg_chain_si_words(h);
  int wrong = 0;
  for (int edge = 1; edge <= 16 && wrong < 3; ++edge) {
    h.tick();
    if (h.pins().tester_so != 0 || mfg_chain_si_words(h) != chain_si_at_reset || h.scan_en() ||
        h.clamp_en()) {
      h.error("tester_so, scan_en or clamp_en not at reset value, or chain_si changed, at edge " +
              std::to_string(edge) + " of rst_n");
      ++wrong;
    }
  }
  h.set_rst_n(true);
  h.tester = nullptr;
  h.resetctl = ResetControllerModel{};
  expect_strobes_before(h, tester, reset_edge);

  // A fresh run, configured from the first cycle after the release
  MfgRun run = run_manufacturing(h, spec, false);
  expect_complete_log(h, read_mfg_log(h));
  expect_idle_outputs(h);
  expect_capture_windows(h, spec, size_t(spec.patterns()));
  if (!h.handoff_done) h.error("reset handoff did not complete");
  return h.errors();
}

int test_mfg_reset_rst_n(const TestContext& t) { return run_mfg_reset(t, MfgReset::RST_N); }
int test_mfg_reset_rst_b_n(const TestContext& t) { return run_mfg_reset(t, MfgReset::RST_B_N); }

// trst_n alone in mid-run changes no tester output, and the run is complete
int test_mfg_reset_trst_n(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  MfgSpec spec = basic_spec(20, 1, 8, t.seed);
  spec.cfg.mfg_capture = CaptureCfg{3, 2, true, 5};
  make_streams(spec, rng, 8);
  Harness h(t.argc, t.argv, t.seed, spec.faulty());
  uint64_t assert_edge = 0;
  MfgRun run = run_manufacturing(h, spec, true, [&] {
    if (!assert_edge && h.shifts_this_run == 70) {
      h.set_trst_n(false);
      assert_edge = h.cycle();
    } else if (assert_edge && h.cycle() == assert_edge + 40) {
      h.set_trst_n(true);
    }
  });
  if (!assert_edge) h.error("trst_n was never asserted in the run");
  expect_complete_log(h, read_mfg_log(h));
  expect_idle_outputs(h);
  expect_capture_windows(h, spec, size_t(spec.patterns()));
  if (!h.handoff_done) h.error("reset handoff did not complete");
  return h.errors();
}

using TestFunction = int (*)(const TestContext&);

const std::map<std::string, TestFunction>& registry() {
  static const std::map<std::string, TestFunction> tests = {
      {"mfg_compressed_l200", test_mfg_compressed_l200},
      {"mfg_compressed_short", test_mfg_compressed_short},
      {"mfg_fault", test_mfg_fault},
      {"mfg_x_unmasked", test_mfg_x_unmasked},
      {"mfg_override", test_mfg_override},
      {"mfg_complete", test_mfg_complete},
      {"mfg_droop", test_mfg_droop},
      {"mfg_droop_sync", test_mfg_droop_sync},
      {"mfg_droop_warmup", test_mfg_droop_warmup},
      {"mfg_abort_sync", test_mfg_abort_sync},
      {"mfg_abort_warmup", test_mfg_abort_warmup},
      {"mfg_abort_shift", test_mfg_abort_shift},
      {"mfg_abort_launch_capture", test_mfg_abort_launch_capture},
      {"mfg_capture_sweep", test_mfg_capture_sweep},
      {"mfg_reset_rst_n", test_mfg_reset_rst_n},
      {"mfg_reset_rst_b_n", test_mfg_reset_rst_b_n},
      {"mfg_reset_trst_n", test_mfg_reset_trst_n},
  };
  return tests;
}

int run_registered(TestFunction test, int argc, char** argv, uint64_t seed) {
  return test(TestContext{argc, argv, seed});
}

std::string base_name(const std::string& name) {
  // A numbered variant such as mfg_fault_s3 runs mfg_fault
  if (registry().count(name)) return name;
  size_t cut = name.rfind("_s");
  return cut == std::string::npos ? name : name.substr(0, cut);
}

}  // namespace

bool is_mfg_test(const std::string& name) { return registry().count(base_name(name)) != 0; }

int run_mfg_test(const std::string& name, int argc, char** argv, uint64_t seed) {
  auto found = registry().find(base_name(name));
  if (found == registry().end()) {
    std::printf("unknown test %s\n", name.c_str());
    return 1;
  }
  return run_registered(found->second, argc, argv, seed);
}

}  // namespace uvl
