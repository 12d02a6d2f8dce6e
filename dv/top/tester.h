// Tester model for manufacturing mode
#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <utility>
#include <vector>

#include "../model/uvl_model.h"

namespace uvl {

// The tester drives random bits on tester_si until it has found the sync
// sequence. It aligns where the first 0xA5 turns into 0x5A (edge E_1 + 2),
// which fixes E_0, and then keeps its own 4-edge grid: from slot 8 on the
// bits of slot n go out after edge E_n - 1 and are replaced by random bits
// after edge E_n + 2, and the value of slot m is strobed after edge E_m + 4,
// halfway through its window. Every strobed bit is compared, and those the
// prediction marks as X are skipped and counted.
class Tester {
 public:
  struct Mismatch {
    int slot;
    uint8_t seen;
    uint8_t expected;
    uint8_t x_bits;
  };

  Tester(const ManufacturingPrediction& expected, const std::vector<uint8_t>& tester_si, int extra_slots = 8,
         uint64_t noise_seed = 1);

  // After each clk rising edge: tester_so as it stands, returns tester_si
  uint8_t edge(uint64_t cycle, uint8_t tester_so);

  bool aligned() const { return aligned_; }
  uint64_t slot_edge(int slot) const { return first_edge_ + 4 * static_cast<uint64_t>(slot); }
  int strobed() const { return strobed_; }
  bool finished() const { return strobed_ >= static_cast<int>(expected_.size()) + extra_slots_; }
  int x_bits_skipped() const { return x_bits_skipped_; }
  int off_grid_changes() const { return off_grid_changes_; }
  int stray_edges() const { return stray_edges_; }  // tester_so not 0 before E_0 + 2
  const std::vector<Mismatch>& mismatches() const { return mismatches_; }
  const std::vector<int>& seen() const { return seen_; }  // per slot, -1 before its strobe
  std::vector<int> x_slots_skipped() const;
  std::string report(int limit = 10) const;

 private:
  void observe(uint64_t offset, uint8_t tester_so, uint8_t previous);
  uint8_t noise();

  std::vector<uint8_t> expected_;
  std::vector<uint8_t> expected_x_;
  std::vector<uint8_t> stream_;
  int extra_slots_;
  uint64_t noise_state_;
  bool aligned_ = false;
  uint64_t first_edge_ = 0;  // E_0
  uint8_t driven_ = 0;
  uint8_t last_so_ = 0;
  std::deque<std::pair<uint64_t, uint8_t>> history_;  // edges before the alignment
  int nonzero_before_alignment_ = 0;
  int strobed_ = 0;
  int x_bits_skipped_ = 0;
  int off_grid_changes_ = 0;
  int stray_edges_ = 0;
  std::vector<Mismatch> mismatches_;
  std::vector<int> seen_;
  std::vector<int> x_slots_;
};

}  // namespace uvl
