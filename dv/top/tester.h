// Tester model for manufacturing mode
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "../model/uvl_model.h"

namespace uvl {

// The tester holds tester_si at the first slot's channel bits until it sees
// the first 0xA5 on tester_so, which starts at edge E_0 + 2. From then on it
// keeps its own 4-edge grid: the bits of slot n go out after edge E_n - 1,
// and the value of slot m is strobed after edge E_m + 4, halfway through its
// window. Strobed bits that the prediction marks as X are skipped and counted.
class Tester {
 public:
  struct Mismatch {
    int slot;
    uint8_t seen;
    uint8_t expected;
    uint8_t x_bits;
  };

  Tester(const ManufacturingPrediction& expected, const std::vector<uint8_t>& tester_si, int extra_slots = 8);

  // After each clk rising edge: tester_so as it stands, returns tester_si
  uint8_t edge(uint64_t cycle, uint8_t tester_so);

  bool aligned() const { return aligned_; }
  uint64_t slot_edge(int slot) const { return first_edge_ + 4 * static_cast<uint64_t>(slot); }
  int strobed() const { return strobed_; }
  bool finished() const { return strobed_ >= static_cast<int>(expected_.size()) + extra_slots_; }
  int x_bits_skipped() const { return x_bits_skipped_; }
  int off_grid_changes() const { return off_grid_changes_; }
  const std::vector<Mismatch>& mismatches() const { return mismatches_; }
  const std::vector<int>& seen() const { return seen_; }  // per slot, -1 before its strobe
  std::vector<int> x_slots_skipped() const;
  std::string report(int limit = 10) const;

 private:
  std::vector<uint8_t> expected_;
  std::vector<uint8_t> expected_x_;
  std::vector<uint8_t> stream_;
  int extra_slots_;
  bool aligned_ = false;
  uint64_t first_edge_ = 0;  // E_0
  uint8_t driven_ = 0;
  uint8_t last_so_ = 0;
  int strobed_ = 0;
  int x_bits_skipped_ = 0;
  int off_grid_changes_ = 0;
  std::vector<Mismatch> mismatches_;
  std::vector<int> seen_;
  std::vector<int> x_slots_;
};

}  // namespace uvl
