// Partition model: 512 scan chains, two capture domains, X sources and faults
#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace uvl {

constexpr int kNumChains = 512;
constexpr int kChainWords = kNumChains / 64;

using Bits512 = std::array<uint64_t, kChainWords>;

inline bool bit_of(const Bits512& bits, int chain) {
  return (bits[chain >> 6] >> (chain & 63)) & 1;
}

inline void set_bit(Bits512& bits, int chain, bool value) {
  uint64_t mask = uint64_t(1) << (chain & 63);
  if (value)
    bits[chain >> 6] |= mask;
  else
    bits[chain >> 6] &= ~mask;
}

struct XSource {
  int chain;
  int flop;
  int first_capture;
  int last_capture;
};

struct Fault {
  enum Kind { STUCK0, STUCK1, SLOW_RISE, SLOW_FALL, INVERT } kind;
  int chain;
  int flop;
  int first_capture;
  int last_capture;
};

struct PartitionConfig {
  int length = 200;
  uint64_t logic_seed = 1;
  int domain_b_first_chain = 256;
  std::vector<XSource> xs;
  std::vector<Fault> faults;
};

// Each flop's next state is op(a, b, c) of three flops picked anywhere in the
// partition from logic_seed, so paths run inside and across both domains.
// Slow faults compare the D value with the one seen at the previous capture
// edge of the same window: the first edge of a window launches and only a later
// edge can catch a late transition, as in launch-on-capture.
class Partition {
 public:
  explicit Partition(const PartitionConfig& config);

  void reset();
  void set_x_seed(uint64_t seed);
  void shift(const Bits512& si);
  void capture_edge(bool pulse_a, bool pulse_b);
  void end_capture();

  Bits512 so() const;
  Bits512 so_x() const;

  // Inspection helpers for tests
  int length() const { return config_.length; }
  int captures() const { return capture_count_; }
  bool flop(int chain, int index) const;
  bool flop_x(int chain, int index) const;
  bool any_x() const;
  const PartitionConfig& config() const { return config_; }

 private:
  struct Gate {
    uint32_t in[3];
    uint8_t op;
  };

  int slot(int index) const { return (head_ + index) % config_.length; }
  bool domain_b(int chain) const { return chain >= config_.domain_b_first_chain; }
  bool evaluate(uint32_t flop_id, bool& is_x) const;
  bool value(uint32_t flop_id) const;
  bool value_x(uint32_t flop_id) const;
  uint64_t next_random();

  PartitionConfig config_;
  std::vector<Gate> gates_;
  std::vector<Bits512> state_;
  std::vector<Bits512> state_x_;
  int head_ = 0;
  int capture_count_ = 0;
  uint64_t x_random_ = 1;
  std::vector<int> fault_last_d_;
};

}  // namespace uvl
