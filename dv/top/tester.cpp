// Tester model for manufacturing mode
#include "tester.h"

#include <cstdio>

namespace uvl {

Tester::Tester(const ManufacturingPrediction& expected, const std::vector<uint8_t>& tester_si, int extra_slots)
    : expected_(expected.tester_so), expected_x_(expected.tester_so_x), stream_(tester_si), extra_slots_(extra_slots) {
  driven_ = stream_.empty() ? 0 : stream_[0];
  seen_.assign(expected_.size() + static_cast<size_t>(extra_slots_), -1);
}

uint8_t Tester::edge(uint64_t cycle, uint8_t tester_so) {
  const uint8_t previous = last_so_;
  last_so_ = tester_so;

  // Alignment, once, on the first sync word
  if (!aligned_) {
    if (tester_so == 0xA5 && previous != 0xA5 && cycle >= 2) {
      aligned_ = true;
      first_edge_ = cycle - 2;
    }
    return driven_;
  }

  // From here on the grid is the tester's own. tester_so may change only at E_n + 2.
  const uint64_t offset = cycle - first_edge_;
  if (tester_so != previous && offset % 4 != 2) off_grid_changes_++;

  // Strobe slot m after edge E_m + 4
  if (offset >= 4 && offset % 4 == 0) {
    const size_t slot = offset / 4 - 1;
    if (slot < seen_.size()) {
      seen_[slot] = tester_so;
      const uint8_t expected = slot < expected_.size() ? expected_[slot] : 0;
      const uint8_t x_bits = slot < expected_x_.size() ? expected_x_[slot] : 0;
      if (x_bits) {
        x_bits_skipped_ += __builtin_popcount(x_bits);
        x_slots_.push_back(static_cast<int>(slot));
      }
      if (((tester_so ^ expected) & ~x_bits) != 0)
        mismatches_.push_back(Mismatch{static_cast<int>(slot), tester_so, expected, x_bits});
      strobed_++;
    }
  }

  // Drive slot n after edge E_n - 1, so it is stable from E_n to E_n + 3
  if ((offset + 1) % 4 == 0) {
    const size_t slot = (offset + 1) / 4;
    driven_ = slot < stream_.size() ? stream_[slot] : 0;
  }
  return driven_;
}

std::vector<int> Tester::x_slots_skipped() const { return x_slots_; }

std::string Tester::report(int limit) const {
  std::string text;
  char line[160];
  std::snprintf(line, sizeof line, "tester: %s, E_0 at cycle %llu, %d slots strobed, %zu mismatches, %d X bits skipped",
                aligned_ ? "aligned" : "never aligned", static_cast<unsigned long long>(first_edge_), strobed_,
                mismatches_.size(), x_bits_skipped_);
  text += line;
  int shown = 0;
  for (const Mismatch& mismatch : mismatches_) {
    if (shown++ >= limit) break;
    std::snprintf(line, sizeof line, "\n  slot %d: seen 0x%02x, expected 0x%02x, X bits 0x%02x", mismatch.slot,
                  mismatch.seen, mismatch.expected, mismatch.x_bits);
    text += line;
  }
  return text;
}

}  // namespace uvl
