// Partition model: 512 scan chains, two capture domains, X sources and faults
#pragma once

#include <array>
#include <cstddef>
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

// A fault with net set sits on the output of that partition net instead of
// a flop, and takes the stuck and invert kinds only
struct Fault {
  enum Kind { STUCK0, STUCK1, SLOW_RISE, SLOW_FALL, INVERT } kind;
  int chain;
  int flop;
  int first_capture;
  int last_capture;
  int net = -1;
};

struct ChainPosition {
  int chain = -1;
  int flop = 0;
};

// A net that random patterns rarely set: the AND of its inputs. Its value is
// XORed into the capture of target, or reaches no scan flop for chain -1.
struct PartitionNet {
  std::vector<ChainPosition> inputs;
  ChainPosition target;
};

// While a control point acts, the first forced inputs of its net read 1. It
// acts while tp_en[group] and tp_mode are high and, for a data position with
// chain 0 or above, while that flop holds 1.
struct ControlPoint {
  int group = 0;
  int net = 0;
  int forced = 0;
  ChainPosition data;
};

// An observe point XORs its net into the capture of target under tp_en[group]
// and tp_mode
struct ObservePoint {
  int group = 0;
  int net = 0;
  ChainPosition target;
};

struct PartitionConfig {
  int length = 200;
  uint64_t logic_seed = 1;
  int domain_b_first_chain = 256;
  std::vector<XSource> xs;
  std::vector<Fault> faults;
  std::vector<PartitionNet> nets;
  std::vector<ControlPoint> control_points;
  std::vector<ObservePoint> observe_points;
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
  // Test-point enables seen by the following capture edges
  void set_test_points(uint32_t enables, bool mode);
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

  // A net or observe point's share of one flop's D value at this edge
  struct Fold {
    uint32_t flop_id;
    bool value;
    bool is_x;
  };

  // The state is kept as kChainWords words per chain position, by slot. A
  // capture first rotates head_ to 0, so that a flop id is also its bit
  // position in state_.
  int slot(int index) const { return (head_ + index) % config_.length; }
  std::size_t word_at(int chain, int index) const { return std::size_t(slot(index)) * kChainWords + (chain >> 6); }
  bool domain_b(int chain) const { return chain >= config_.domain_b_first_chain; }
  void rotate_to_head();
  void spread_state();
  template <bool WithX>
  void capture_words(const uint64_t (&pulsed)[kChainWords]);
  bool evaluate(uint32_t flop_id, bool& is_x) const;
  bool position_value(const ChainPosition& position, bool& is_x) const;
  bool net_value(std::size_t net, bool& is_x) const;
  std::vector<Fold> folds() const;
  bool d_value(uint32_t flop_id, const std::vector<Fold>& folds, bool& is_x) const;
  bool value(uint32_t flop_id) const;
  bool value_x(uint32_t flop_id) const;
  uint64_t next_random();

  PartitionConfig config_;
  std::vector<Gate> gates_;
  std::vector<uint64_t> op_masks_;  // per word of 64 flops, one mask per gate op
  std::vector<uint64_t> state_;
  std::vector<uint64_t> state_x_;
  std::vector<uint64_t> next_;
  std::vector<uint64_t> next_x_;
  std::vector<uint8_t> flop_bytes_;
  int head_ = 0;
  int capture_count_ = 0;
  uint64_t x_random_ = 1;
  std::vector<int> fault_last_d_;
  uint32_t tp_enables_ = 0;
  bool tp_mode_ = false;
};

}  // namespace uvl
