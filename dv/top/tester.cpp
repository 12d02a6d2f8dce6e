// Tester model for manufacturing mode
#include "tester.h"

#include <cstdio>

namespace uvl {

namespace {

// Edges kept before the alignment, enough to replay E_0 - 1 to E_1 + 2
constexpr size_t kHistoryEdges = 8;

}  // namespace

Tester::Tester(const ManufacturingPrediction& expected, const std::vector<uint8_t>& tester_si, int extra_slots,
               uint64_t noise_seed)
    : expected_(expected.tester_so),
      expected_x_(expected.tester_so_x),
      stream_(tester_si),
      extra_slots_(extra_slots),
      noise_state_(noise_seed) {
  seen_.assign(expected_.size() + static_cast<size_t>(extra_slots_), -1);
  driven_ = noise();
}

uint8_t Tester::noise() {
  uint64_t z = (noise_state_ += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return static_cast<uint8_t>((z ^ (z >> 31)) >> 56);
}

// One edge at E_0 + offset on the tester's grid
void Tester::observe(uint64_t offset, uint8_t tester_so, uint8_t previous) {
  if (tester_so != previous && offset % 4 != 2) off_grid_changes_++;
  if (offset < 4 || offset % 4 != 0) return;

  // Strobe slot m after edge E_m + 4
  const size_t slot = offset / 4 - 1;
  if (slot >= seen_.size()) return;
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

uint8_t Tester::edge(uint64_t cycle, uint8_t tester_so) {
  const uint8_t previous = last_so_;
  last_so_ = tester_so;

  // Search for the sync sequence, then replay the edges from E_0 - 1
  if (!aligned_) {
    history_.emplace_back(cycle, tester_so);
    if (history_.size() > kHistoryEdges) history_.pop_front();
    if (tester_so != 0) nonzero_before_alignment_++;
    if (!(tester_so == 0x5A && previous == 0xA5 && cycle >= 6)) {
      driven_ = noise();
      return driven_;
    }
    aligned_ = true;
    first_edge_ = cycle - 6;
    uint8_t before = 0;
    int nonzero_in_sync = 0;
    for (const auto& entry : history_) {
      if (entry.first >= first_edge_) observe(entry.first - first_edge_, entry.second, before);
      if (entry.first >= first_edge_ + 2 && entry.second != 0) nonzero_in_sync++;
      before = entry.second;
    }
    stray_edges_ = nonzero_before_alignment_ - nonzero_in_sync;
    history_.clear();
    driven_ = noise();
    return driven_;
  }

  const uint64_t offset = cycle - first_edge_;
  observe(offset, tester_so, previous);

  // Slot n's bits stand from E_n to E_n + 2. The sync slots and edge E_n + 3
  // get random bits, because the block must ignore them there.
  if (offset % 4 == 3) {
    const size_t slot = (offset + 1) / 4;
    driven_ = slot >= static_cast<size_t>(kSyncSlots) && slot < stream_.size() ? stream_[slot] : noise();
  } else if (offset % 4 == 2) {
    driven_ = noise();
  }
  return driven_;
}

std::vector<int> Tester::x_slots_skipped() const { return x_slots_; }

std::string Tester::report(int limit) const {
  std::string text;
  char line[200];
  std::snprintf(line, sizeof line,
                "tester: %s, E_0 at cycle %llu, %d slots strobed, %zu mismatches, %d X bits skipped, "
                "%d stray edges before the sync",
                aligned_ ? "aligned" : "never aligned", static_cast<unsigned long long>(first_edge_), strobed_,
                mismatches_.size(), x_bits_skipped_, stray_edges_);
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
