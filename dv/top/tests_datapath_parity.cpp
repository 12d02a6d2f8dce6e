// Parity checks of the compactor pipeline and the MISR snapshot tag
#include <cstdio>
#include <string>
#include <vector>

#include "tests.h"

namespace uvl {

namespace {

enum class Upset {
  kFlip,   // flip one bit, once
  kStuck,  // hold one bit of stage 0 at the inverse of its sample, from a hold cycle on
};

struct ParityTarget {
  const char* test;
  const char* path;  // below the top level
  Upset upset;
  int bit;
  bool mfg;
};

// Every checked register of the pipeline, once in each mode
const ParityTarget kTargets[] = {
    {"parity_compact_chain", "u_compact.compact_chain_so_s0_q", Upset::kStuck, 301, false},
    {"parity_compact_chain_mfg", "u_compact.compact_chain_so_s0_q", Upset::kStuck, 77, true},
    {"parity_compact_tag", "u_compact.compact_tag_s0_q", Upset::kFlip, 3, false},
    {"parity_compact_tag_mfg", "u_compact.compact_tag_s0_q", Upset::kFlip, 9, true},
    {"parity_compact_word", "u_compact.compact_space_s1_q", Upset::kFlip, 41, false},
    {"parity_compact_word_mfg", "u_compact.compact_space_s1_q", Upset::kFlip, 12, true},
    {"parity_compact_tag_s1", "u_compact.compact_tag_s1_q", Upset::kFlip, 17, false},
    {"parity_compact_tag_s1_mfg", "u_compact.compact_tag_s1_q", Upset::kFlip, 6, true},
    {"parity_compact_tester", "u_compact.compact_tester_s2_q", Upset::kFlip, 5, false},
    {"parity_compact_tester_mfg", "u_compact.compact_tester_s2_q", Upset::kFlip, 2, true},
    {"parity_compact_delay", "u_compact.compact_delay_data_q", Upset::kFlip, 27, false},
    {"parity_compact_delay_mfg", "u_compact.compact_delay_data_q", Upset::kFlip, 50, true},
    {"parity_compact_tester_so", "u_compact.tester_so_q", Upset::kFlip, 4, true},
    {"parity_compact_tester_so_bist", "u_compact.tester_so_q", Upset::kFlip, 0, false},
    {"parity_misr_snapshot_tag", "u_misr.misr_snapshot_tag_q", Upset::kFlip, 11, false},
};

const char kTopScope[] = "top.uvl_top.";
const char kSampledPath[] = "top.uvl_top.u_compact.compact_valid_s0_q";

const ParityTarget* find_target(const std::string& test) {
  for (const ParityTarget& target : kTargets)
    if (test == target.test) return &target;
  return nullptr;
}

bool read_bit(Harness& h, const std::string& path, int bit, bool& value) {
  std::vector<uint32_t> words;
  if (!h.read_signal(path, words) || size_t(bit / 32) >= words.size()) return false;
  value = (words[size_t(bit / 32)] >> (bit % 32)) & 1;
  return true;
}

// A run of two intervals of four patterns at L = 16, upset in the second
// window. A stuck stage 0 bit is placed in the first hold cycle after a
// sample, so the register shows it while the sequencer leaves it alone.
int run_parity(const TestContext& t, const ParityTarget& target) {
  std::mt19937_64 rng(t.seed);
  const int length = 16, patterns = 4;
  RunSpec spec = basic_spec(length, 2, patterns, t.seed);
  if (target.mfg) {
    spec.cfg.mode = 1;
  } else {
    make_records(spec, rng);
  }
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  std::string path = std::string(kTopScope) + target.path;
  if (!h.signal_exists(path) || target.bit >= h.signal_width(path)) {
    h.error("register bit " + path + "[" + std::to_string(target.bit) + "] not in the design");
    return h.errors();
  }
  std::printf("upsetting %s bit %d (%d bits) in a %s run\n", path.c_str(), target.bit,
              h.signal_width(path), target.mfg ? "manufacturing" : "BIST");
  h.strict_timing = false;
  if (target.mfg) {
    h.allowed_captures.clear();
  } else {
    load_image(h, spec);
  }
  h.power_on_reset();
  configure(h, spec);
  start(h);

  if (!h.wait_for([&] { return h.shifts_this_run >= uint64_t(length + length / 2); }, 100000,
                  "second window"))
    return h.errors();
  if (target.upset == Upset::kStuck) {
    bool sampled = false;
    if (!h.wait_for([&] { return read_bit(h, kSampledPath, 0, sampled) && sampled; }, 64,
                    "a stage 0 sample"))
      return h.errors();
  } else {
    h.ticks(2);
  }
  if (h.rh_req_rise_count) h.error("rh_req rose before the upset");

  h.mark_upset();
  bool value = false;
  if (!read_bit(h, path, target.bit, value)) h.error("could not read " + path);
  bool done = target.upset == Upset::kStuck ? h.hold_bit(path, target.bit, !value)
                                            : h.flip_bit(path, target.bit);
  if (!done) h.error("could not upset " + path);
  uint64_t fault_cycle = h.cycle();
  if (!h.wait_for([&] { return h.rh_req(); }, 2000, "rh_req after the upset")) {
    h.release_bits();
    return h.errors();
  }
  long long cycles = (long long)(h.rh_req_rise_cycle - fault_cycle);
  std::printf("fault at cycle %llu, rh_req at %llu\n", (unsigned long long)fault_cycle,
              (unsigned long long)h.rh_req_rise_cycle);
  metric("bist_fault_to_rh_req_cycles", cycles);
  if (cycles > 256) h.error("BIST fault to rh_req over 256 cycles");

  StopExpect stop{kResultBistFault, kCauseMisrParity};
  Log log = expect_stopped_run(h, stop);
  h.release_bits();
  std::printf("RESULT %u CAUSE 0x%05x after %llu shifts\n", result_code(log.result), log.cause,
              (unsigned long long)h.shifts_this_run);
  return h.errors();
}

int test_parity(const TestContext& t) {
  const ParityTarget* target = find_target(t.name);
  if (!target) {
    std::printf("no parity target for %s\n", t.name.c_str());
    return 1;
  }
  return run_parity(t, *target);
}

const bool registered = register_tests({
    {"parity_compact_chain", test_parity},
    {"parity_compact_chain_mfg", test_parity},
    {"parity_compact_tag", test_parity},
    {"parity_compact_tag_mfg", test_parity},
    {"parity_compact_word", test_parity},
    {"parity_compact_word_mfg", test_parity},
    {"parity_compact_tag_s1", test_parity},
    {"parity_compact_tag_s1_mfg", test_parity},
    {"parity_compact_tester", test_parity},
    {"parity_compact_tester_mfg", test_parity},
    {"parity_compact_delay", test_parity},
    {"parity_compact_delay_mfg", test_parity},
    {"parity_compact_tester_so", test_parity},
    {"parity_compact_tester_so_bist", test_parity},
    {"parity_misr_snapshot_tag", test_parity},
});

}  // namespace

}  // namespace uvl
