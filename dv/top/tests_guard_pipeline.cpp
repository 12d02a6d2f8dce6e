// Guard checks of the low-toggle selection and the capture trains, forced faults
#include <cstdio>

#include "tests.h"

namespace uvl {

namespace {

const char kSelectionPath[] = "top.uvl_top.u_seq.u_toggle.selection_q";
const char kCapturePath[] = "top.uvl_top.u_seq.u_capture.capture_cfg_q";

// Bit of the packed capture setting {stagger[2:0], b_first, pulses_b_m1, pulses_a_m1}
const int kPulsesBLowBit = 2;

RunSpec pipeline_spec(std::mt19937_64& rng, uint64_t seed, int intervals, int patterns,
                      int length) {
  RunSpec spec = basic_spec(length, intervals, patterns, seed);
  spec.records.resize(size_t(intervals));
  for (int i = 0; i < intervals; ++i) {
    spec.records[size_t(i)].index = i;
    spec.records[size_t(i)].seed = rng() | 1;
    spec.records[size_t(i)].cap = random_capture(rng);
    spec.records[size_t(i)].low_toggle = 0;
  }
  return spec;
}

// A bit of the sequencer's selection held at a wrong value two shifts into
// interval 1, whose share is 3: the guard's own copy differs at the next held
// step, a BIST fault with cause 15 that reaches rh_req within 256 cycles
int test_guard_pipeline_toggle(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int intervals = 2, patterns = 4, length = 16, share = 3;
  RunSpec spec = pipeline_spec(rng, t.seed, intervals, patterns, length);
  spec.records[1].low_toggle = share;
  make_records(spec, rng, false);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  if (!h.signal_exists(kSelectionPath)) {
    h.error(std::string(kSelectionPath) + " not found in the design");
    return h.errors();
  }

  // A group that pattern 0 of interval 1 does not hold, from the model's
  // selection, checked against the specification's example selector 0x81
  uint8_t held = held_groups(1, 0, share);
  expect_eq(h, "held groups of interval 1, pattern 0", held, 0x0E);
  int group = 0;
  while (group < kChainGroups && (held >> group & 1)) ++group;
  std::printf("interval 1 pattern 0 holds groups 0x%02x, holding group %d\n", held, group);

  h.strict_timing = false;
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  uint64_t target_shift = uint64_t(patterns * length + 2);
  if (!h.wait_for([&] { return h.shifts_this_run >= target_shift; }, 100000,
                  "interval 1's first window"))
    return h.errors();
  if (h.rh_req_rise_count) h.error("rh_req rose before the fault");
  h.mark_upset();
  if (!h.hold_bit(kSelectionPath, group, true)) h.error("could not hold the selection bit");
  uint64_t fault_cycle = h.cycle();
  if (!h.wait_for([&] { return h.rh_req(); }, 2000, "rh_req after the fault")) return h.errors();
  long long cycles = (long long)(h.rh_req_rise_cycle - fault_cycle);
  std::printf("fault at cycle %llu, rh_req at %llu\n", (unsigned long long)fault_cycle,
              (unsigned long long)h.rh_req_rise_cycle);
  metric("toggle_fault_to_rh_req_cycles", cycles);
  if (cycles > 256) h.error("BIST fault to rh_req over 256 cycles");

  StopExpect stop{kResultBistFault, kCauseConfigCopy};
  stop.max_cycles = 100000;
  Log log = expect_stopped_run(h, stop);
  h.release_bits();
  std::printf("RESULT %u CAUSE 0x%05x\n", result_code(log.result), log.cause);
  return h.errors();
}

// The sequencer's committed capture setting held at two B pulses where the
// record asks for one: the first train differs from the record and is
// checked at the next window's first shift, a BIST fault with cause 14
int test_guard_pipeline_capture(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int intervals = 2, patterns = 4, length = 16;
  RunSpec spec = pipeline_spec(rng, t.seed, intervals, patterns, length);
  for (IntervalRecord& record : spec.records) {
    record.cap.pulses_a = 2;
    record.cap.pulses_b = 1;
    record.cap.b_first = false;
    record.cap.stagger = 2;
  }
  make_records(spec, rng, false);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  if (!h.signal_exists(kCapturePath)) {
    h.error(std::string(kCapturePath) + " not found in the design");
    return h.errors();
  }
  h.strict_timing = false;
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  h.mark_upset();
  if (!h.hold_bit(kCapturePath, kPulsesBLowBit, true)) h.error("could not hold the setting bit");
  start(h);
  if (!h.wait_for([&] { return h.rh_req(); }, 100000, "rh_req after the first train"))
    return h.errors();
  std::printf("rh_req at cycle %llu after %llu shifts\n",
              (unsigned long long)h.rh_req_rise_cycle, (unsigned long long)h.shifts_this_run);
  if (h.shifts_this_run > uint64_t(2 * length))
    h.error("the run went on past the second window");

  StopExpect stop{kResultBistFault, kCauseCountMismatch};
  stop.max_cycles = 100000;
  Log log = expect_stopped_run(h, stop);
  h.release_bits();
  std::printf("RESULT %u CAUSE 0x%05x\n", result_code(log.result), log.cause);
  return h.errors();
}

const bool registered = register_tests({
    {"guard_pipeline_toggle", test_guard_pipeline_toggle},
    {"guard_pipeline_capture", test_guard_pipeline_capture},
});

}  // namespace

}  // namespace uvl
