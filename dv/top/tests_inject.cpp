// Self-check injection through the top level
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "tests.h"

namespace uvl {

namespace {

enum class Upset {
  kExtraHot,  // set a zero bit of a one-hot state register, once
  kFlip,      // flip one bit, once
  kHold,      // hold one bit at a value from before the start (a stuck flop)
};

struct InjectTarget {
  const char* test;
  const char* path;  // below the top level
  Upset upset;
  int bit;
  bool value;  // for kHold
  uint32_t cause;
};

// The registers the tests upset. Names follow the RTL, so this table is the
// one place to change when a unit is reorganised.
const InjectTarget kTargets[] = {
    {"inject_onehot_seq", "u_seq.state_q", Upset::kExtraHot, 0, false, kCauseOneHot},
    {"inject_onehot_occ", "u_occ.state_q", Upset::kExtraHot, 0, false, kCauseOneHot},
    {"inject_onehot_isol", "u_isol.state_q", Upset::kExtraHot, 0, false, kCauseOneHot},
    {"inject_onehot_store", "u_store.state_q", Upset::kExtraHot, 0, false, kCauseOneHot},
    {"inject_prpg_ring", "u_prpg.prpg_ring_q", Upset::kFlip, 37, false, kCausePrpgParity},
    {"inject_misr_bit", "u_misr.misr_signature_q", Upset::kFlip, 22, false, kCauseMisrParity},
    {"inject_config_copy", "u_access.u_regs.cfg_inv_q", Upset::kFlip, 0, false,
     kCauseConfigCopy},
    {"inject_compare_tree_a", "u_guard.u_compare.tree_a_chunk_equal_q1", Upset::kHold, 0, false,
     kCauseRailsDisagree},
    {"inject_compare_tree_b", "u_guard.u_compare.tree_b_chunk_mismatch_q1", Upset::kHold, 0, true,
     kCauseRailsDisagree},
    {"inject_count_shifts", "u_guard.u_count.count_shifts_q", Upset::kFlip, 0, false,
     kCauseCountMismatch},
};

const char kTopScope[] = "top.uvl_top.";

std::string full_path(const InjectTarget& target) { return std::string(kTopScope) + target.path; }

const InjectTarget* find_target(const std::string& test) {
  for (const InjectTarget& target : kTargets)
    if (test == target.test) return &target;
  return nullptr;
}

// +upset_bit=N picks another bit, to explore beyond the listed one
int upset_bit_argument(const TestContext& t) {
  for (int n = 1; n < t.argc; ++n)
    if (!std::strncmp(t.argv[n], "+upset_bit=", 11)) return std::atoi(t.argv[n] + 11);
  return -1;
}

bool upset_now(Harness& h, const InjectTarget& target, int chosen_bit) {
  std::string path = full_path(target);
  if (chosen_bit >= 0) return h.flip_bit(path, chosen_bit);
  if (target.upset == Upset::kFlip) return h.flip_bit(path, target.bit);
  std::vector<uint32_t> words;
  if (!h.read_signal(path, words)) return false;
  int width = h.signal_width(path);
  for (int bit = 0; bit < width; ++bit)
    if (!(words[size_t(bit / 32)] >> (bit % 32) & 1)) {
      std::printf("state 0x%x, setting bit %d\n", words[0], bit);
      return h.flip_bit(path, bit);
    }
  return false;
}

// A BIST run of two intervals, upset in the second window of interval 0 (or
// held from the start for a compare tree, whose fault shows at the compare
// of interval 0 after the last shift of window P)
int run_inject(const TestContext& t, const InjectTarget& target, int chosen_bit) {
  std::mt19937_64 rng(t.seed);
  const int length = 16, patterns = 4;
  RunSpec spec = basic_spec(length, 2, patterns, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  std::string path = full_path(target);
  if (!h.signal_exists(path)) {
    h.error("register " + path + " not found in the design");
    return h.errors();
  }
  std::printf("upsetting %s (%d bits)\n", path.c_str(), h.signal_width(path));
  h.strict_timing = false;
  h.record_shift_windows = true;
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);

  uint64_t fault_cycle = 0;
  if (target.upset == Upset::kHold) {
    if (!h.hold_bit(path, target.bit, target.value)) h.error("could not hold " + path);
    start(h);
    if (!h.wait_for([&] { return h.rh_req(); }, 100000, "rh_req")) return h.errors();
    if (h.shift_windows.size() <= size_t(patterns) ||
        h.shift_windows[size_t(patterns)].shifts < length) {
      h.error("the run ended before interval 0's last pattern was unloaded");
      return h.errors();
    }
    fault_cycle = h.shift_windows[size_t(patterns)].last_shift_cycle;
  } else {
    start(h);
    uint64_t target_shift = uint64_t(length + length / 2);
    if (!h.wait_for([&] { return h.shifts_this_run >= target_shift; }, 100000, "second window"))
      return h.errors();
    h.ticks(2);
    if (h.rh_req_rise_count) h.error("rh_req rose before the upset");
    h.mark_upset();
    if (!upset_now(h, target, chosen_bit)) h.error("could not upset " + path);
    fault_cycle = h.cycle();
    if (!h.wait_for([&] { return h.rh_req(); }, 2000, "rh_req after the upset")) {
      Log log = read_log(h);
      std::printf("RESULT %u CAUSE 0x%05x STATUS 0x%08x clamp_en %d scan_en %d q_reqn %x\n",
                  result_code(log.result), log.cause, log.status, int(h.clamp_en()),
                  int(h.scan_en()), unsigned(h.q_reqn()));
      return h.errors();
    }
  }
  long long cycles = (long long)(h.rh_req_rise_cycle - fault_cycle);
  std::printf("fault at cycle %llu, rh_req at %llu\n", (unsigned long long)fault_cycle,
              (unsigned long long)h.rh_req_rise_cycle);
  metric("bist_fault_to_rh_req_cycles", cycles);
  if (cycles > 256) h.error("BIST fault to rh_req over 256 cycles");

  // Either the exit completes, or the backstop holds the safe state
  bool ended = false;
  for (int n = 0; n < 100 && !ended; ++n) {
    h.ticks(200);
    uint32_t status = h.read(kRegStatus);
    ended = !(status & 4) && result_code(h.read(kRegResult)) != kResultRunning;
  }
  h.release_bits();
  h.ticks(16);
  Log log = read_log(h);
  std::printf("RESULT %u CAUSE 0x%05x\n", result_code(log.result), log.cause);
  if (!(log.cause & target.cause)) h.error("CAUSE lacks the expected cause bit");
  expect_error_pair(h, true);
  if (ended) {
    expect_eq(h, "RESULT", result_code(log.result), kResultBistFault);
    if (!h.handoff_done) h.error("reset handoff did not complete");
    expect_idle_outputs(h);
  } else {
    std::printf("the block holds the safe state\n");
    expect_eq(h, "rh_req in the safe state", h.rh_req(), 1);
    expect_eq(h, "clamp_en in the safe state", h.clamp_en(), 1);
    expect_eq(h, "scan_en in the safe state", h.scan_en(), 0);
    expect_eq(h, "q_reqn in the safe state", h.q_reqn(), 0);
    if (result_code(log.result) != kResultBistFault && result_code(log.result) != kResultRunning)
      h.error("RESULT neither BIST fault nor running in the safe state");
  }
  return h.errors();
}

int test_inject(const TestContext& t) {
  const InjectTarget* target = find_target(t.name);
  if (!target) {
    std::printf("no injection target for %s\n", t.name.c_str());
    return 1;
  }
  return run_inject(t, *target, upset_bit_argument(t));
}

// Every bit of every state register flipped in turn, one run each: a zero
// bit makes the state two-hot and the hot bit makes it zero-hot
int test_inject_onehot_sweep(const TestContext& t) {
  std::vector<std::string> failed;
  for (const InjectTarget& target : kTargets) {
    if (target.upset != Upset::kExtraHot) continue;
    int width = 0;
    {
      Harness probe(t.argc, t.argv, t.seed, PartitionConfig{8});
      width = probe.signal_width(full_path(target));
    }
    if (!width) failed.push_back(std::string(target.path) + " not found");
    for (int bit = 0; bit < width; ++bit) {
      std::printf("--- %s bit %d\n", target.path, bit);
      if (run_inject(t, target, bit)) failed.push_back(std::string(target.path) + " bit " + std::to_string(bit));
    }
  }
  for (const std::string& name : failed) std::printf("failed: %s\n", name.c_str());
  return int(failed.size());
}

// A flipped bit of the guard's own shift count shows as a count mismatch.
// The count is checked at points of the run that the ports do not show, so
// the cycles from the upset to rh_req are printed but not held to 256.
int test_inject_count(const TestContext& t) {
  const InjectTarget* target = find_target(t.name);
  if (!target) return 1;
  std::mt19937_64 rng(t.seed);
  const int length = 16, patterns = 4;
  RunSpec spec = basic_spec(length, 2, patterns, t.seed);
  make_records(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  std::string path = full_path(*target);
  if (!h.signal_exists(path)) {
    h.error("register " + path + " not found in the design");
    return h.errors();
  }
  h.strict_timing = false;
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  if (!h.wait_for([&] { return h.shifts_this_run >= uint64_t(length + length / 2); }, 100000,
                  "second window"))
    return h.errors();
  h.mark_upset();
  if (!h.flip_bit(path, target->bit)) h.error("could not upset " + path);
  uint64_t upset_cycle = h.cycle();
  if (h.wait_for([&] { return h.rh_req(); }, 100000, "rh_req after the upset"))
    std::printf("upset to rh_req %llu cycles\n", (unsigned long long)(h.cycle() - upset_cycle));
  StopExpect stop{kResultBistFault, target->cause, target->cause};
  stop.max_cycles = 100000;
  Log log = expect_stopped_run(h, stop);
  std::printf("RESULT %u CAUSE 0x%05x after %llu shifts\n", result_code(log.result), log.cause,
              (unsigned long long)h.shifts_this_run);
  return h.errors();
}

// Every register of the table exists, so a renamed one fails here by name
int test_inject_names(const TestContext& t) {
  Harness h(t.argc, t.argv, t.seed, PartitionConfig{8});
  h.power_on_reset();
  for (const InjectTarget& target : kTargets) {
    std::string path = full_path(target);
    int width = h.signal_width(path);
    std::printf("%-24s %-48s %d bits\n", target.test, path.c_str(), width);
    if (!h.signal_exists(path)) h.error(std::string(target.test) + ": " + path + " not found");
    else if (target.bit >= width) h.error(std::string(target.test) + ": bit beyond the register");
  }
  return h.errors();
}

const bool registered = register_tests({
    {"inject_names", test_inject_names},
    {"inject_onehot_seq", test_inject},
    {"inject_onehot_occ", test_inject},
    {"inject_onehot_isol", test_inject},
    {"inject_onehot_store", test_inject},
    {"inject_prpg_ring", test_inject},
    {"inject_misr_bit", test_inject},
    {"inject_config_copy", test_inject},
    {"inject_compare_tree_a", test_inject},
    {"inject_compare_tree_b", test_inject},
    {"inject_onehot_sweep", test_inject_onehot_sweep},
    {"inject_count_shifts", test_inject_count},
});

}  // namespace

}  // namespace uvl
