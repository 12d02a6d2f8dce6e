// Partition model
#include "partition.h"

#include <algorithm>
#include <array>
#include <cstddef>
#include <cstring>
#include <stdexcept>

namespace uvl {

namespace {

uint64_t splitmix(uint64_t& state) {
  uint64_t z = (state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

enum Op : uint8_t { XOR3, AND_XOR, OR_XOR, MAJORITY, MUX, NUM_OPS };

}  // namespace

Partition::Partition(const PartitionConfig& config) : config_(config) {
  const int flops = config_.length * kNumChains;
  uint64_t random = config_.logic_seed * 0x2545F4914F6CDD1Dull + 7;
  gates_.resize(flops);
  for (auto& gate : gates_) {
    for (auto& input : gate.in) input = uint32_t(splitmix(random) % uint64_t(flops));
    gate.op = uint8_t(splitmix(random) % NUM_OPS);
  }
  op_masks_.assign(std::size_t(flops / 64) * NUM_OPS, 0);
  for (int flop_id = 0; flop_id < flops; ++flop_id)
    op_masks_[std::size_t(flop_id / 64) * NUM_OPS + gates_[size_t(flop_id)].op] |= uint64_t(1) << (flop_id & 63);
  fault_last_d_.assign(config_.faults.size(), -1);

  // Test-point declarations
  auto check_position = [&](const ChainPosition& position, bool optional) {
    if (optional && position.chain < 0) return;
    if (position.chain < 0 || position.chain >= kNumChains || position.flop < 0 || position.flop >= config_.length)
      throw std::invalid_argument("partition: chain position outside the chains");
  };
  const int nets = int(config_.nets.size());
  for (const PartitionNet& net : config_.nets) {
    if (net.inputs.empty()) throw std::invalid_argument("partition: net without inputs");
    for (const ChainPosition& input : net.inputs) check_position(input, false);
    check_position(net.target, true);
  }
  for (const ControlPoint& point : config_.control_points) {
    if (point.net < 0 || point.net >= nets || point.group < 0 || point.group >= 32 || point.forced < 0 ||
        point.forced > int(config_.nets[size_t(point.net)].inputs.size()))
      throw std::invalid_argument("partition: bad control point");
    check_position(point.data, true);
  }
  for (const ObservePoint& point : config_.observe_points) {
    if (point.net < 0 || point.net >= nets || point.group < 0 || point.group >= 32)
      throw std::invalid_argument("partition: bad observe point");
    check_position(point.target, false);
  }
  for (const Fault& fault : config_.faults) {
    if (fault.net < 0) continue;
    if (fault.net >= nets || fault.kind == Fault::SLOW_RISE || fault.kind == Fault::SLOW_FALL)
      throw std::invalid_argument("partition: bad net fault");
  }
  reset();
}

void Partition::reset() {
  const std::size_t words = std::size_t(config_.length) * kChainWords;
  state_.assign(words, 0);
  state_x_.assign(words, 0);
  next_.assign(words, 0);
  next_x_.assign(words, 0);
  head_ = 0;
  capture_count_ = 0;
  for (auto& last : fault_last_d_) last = -1;
  tp_enables_ = 0;
  tp_mode_ = false;
}

void Partition::set_test_points(uint32_t enables, bool mode) {
  tp_enables_ = enables;
  tp_mode_ = mode;
}

void Partition::set_x_seed(uint64_t seed) { x_random_ = seed ^ 0x5851F42D4C957F2Dull; }

uint64_t Partition::next_random() { return splitmix(x_random_); }

bool Partition::value(uint32_t flop_id) const { return flop(int(flop_id % kNumChains), int(flop_id / kNumChains)); }

bool Partition::value_x(uint32_t flop_id) const {
  return flop_x(int(flop_id % kNumChains), int(flop_id / kNumChains));
}

bool Partition::flop(int chain, int index) const { return (state_[word_at(chain, index)] >> (chain & 63)) & 1; }

bool Partition::flop_x(int chain, int index) const { return (state_x_[word_at(chain, index)] >> (chain & 63)) & 1; }

bool Partition::any_x() const {
  for (uint64_t bits : state_x_)
    if (bits) return true;
  return false;
}

// An X on any input makes the output X. This is pessimistic for AND, OR and MUX
// but never misses a real X.
bool Partition::evaluate(uint32_t flop_id, bool& is_x) const {
  const Gate& gate = gates_[flop_id];
  bool a = value(gate.in[0]);
  bool b = value(gate.in[1]);
  bool c = value(gate.in[2]);
  is_x = value_x(gate.in[0]) || value_x(gate.in[1]) || value_x(gate.in[2]);
  switch (gate.op) {
    case XOR3: return a ^ b ^ c;
    case AND_XOR: return (a && b) ^ c;
    case OR_XOR: return (a || b) ^ c;
    case MAJORITY: return (a && b) || (a && c) || (b && c);
    default: return c ? b : a;
  }
}

bool Partition::position_value(const ChainPosition& position, bool& is_x) const {
  is_x = flop_x(position.chain, position.flop);
  return flop(position.chain, position.flop);
}

// Three-valued AND of the net's inputs, with its control points ORed into the
// forced inputs, then any fault on the net's output
bool Partition::net_value(size_t net, bool& is_x) const {
  const PartitionNet& declared = config_.nets[net];
  const size_t inputs = declared.inputs.size();
  std::vector<uint8_t> forced_one(inputs, 0), forced_x(inputs, 0);
  for (const ControlPoint& point : config_.control_points) {
    if (size_t(point.net) != net || !tp_mode_ || !((tp_enables_ >> point.group) & 1u)) continue;
    bool act = true, act_x = false;
    if (point.data.chain >= 0) act = position_value(point.data, act_x);
    for (int n = 0; n < point.forced; ++n) {
      if (act && !act_x) forced_one[size_t(n)] = 1;
      if (act_x) forced_x[size_t(n)] = 1;
    }
  }

  bool any_x = false;
  bool value = true;
  for (size_t n = 0; n < inputs; ++n) {
    bool input_x = false;
    bool input = position_value(declared.inputs[n], input_x);
    if (forced_one[n] || (input && !input_x)) continue;
    if (!input_x && !forced_x[n]) {
      value = false;
      break;
    }
    any_x = true;
  }
  is_x = value && any_x;

  for (const Fault& fault : config_.faults) {
    if (size_t(fault.net) != net || fault.net < 0) continue;
    if (capture_count_ < fault.first_capture || capture_count_ > fault.last_capture) continue;
    switch (fault.kind) {
      case Fault::STUCK0: value = false; is_x = false; break;
      case Fault::STUCK1: value = true; is_x = false; break;
      case Fault::INVERT: value = !value; break;
      default: break;
    }
  }
  return value;
}

std::vector<Partition::Fold> Partition::folds() const {
  std::vector<Fold> list;
  if (config_.nets.empty()) return list;
  std::vector<uint8_t> values(config_.nets.size()), values_x(config_.nets.size());
  for (size_t net = 0; net < config_.nets.size(); ++net) {
    bool is_x = false;
    values[net] = net_value(net, is_x);
    values_x[net] = is_x;
    const ChainPosition& target = config_.nets[net].target;
    if (target.chain >= 0)
      list.push_back(Fold{uint32_t(target.flop * kNumChains + target.chain), bool(values[net]), bool(values_x[net])});
  }
  if (!tp_mode_) return list;
  for (const ObservePoint& point : config_.observe_points) {
    if (!((tp_enables_ >> point.group) & 1u)) continue;
    const size_t net = size_t(point.net);
    list.push_back(Fold{uint32_t(point.target.flop * kNumChains + point.target.chain), bool(values[net]),
                        bool(values_x[net])});
  }
  return list;
}

bool Partition::d_value(uint32_t flop_id, const std::vector<Fold>& folds, bool& is_x) const {
  bool d = evaluate(flop_id, is_x);
  for (const Fold& fold : folds) {
    if (fold.flop_id != flop_id) continue;
    d ^= fold.value;
    is_x = is_x || fold.is_x;
  }
  return d;
}

void Partition::shift(const Bits512& si) {
  const int length = config_.length;
  head_ = (head_ + length - 1) % length;
  const std::size_t first = std::size_t(head_) * kChainWords;
  for (int word = 0; word < kChainWords; ++word) {
    state_[first + word] = si[word];
    state_x_[first + word] = 0;
  }
}

void Partition::rotate_to_head() {
  if (head_ == 0) return;
  const std::ptrdiff_t first = std::ptrdiff_t(head_) * kChainWords;
  std::rotate(state_.begin(), state_.begin() + first, state_.end());
  std::rotate(state_x_.begin(), state_x_.begin() + first, state_x_.end());
  head_ = 0;
}

// One byte per flop, the value in bit 0 and the X flag in bit 1, so that a gate
// input is a single load
void Partition::spread_state() {
  static const auto bytes_of = [] {
    std::array<std::array<uint8_t, 8>, 256> table{};
    for (int bits = 0; bits < 256; ++bits)
      for (int n = 0; n < 8; ++n) table[size_t(bits)][size_t(n)] = uint8_t((bits >> n) & 1);
    return table;
  }();
  flop_bytes_.resize(state_.size() * 64);
  uint8_t* out = flop_bytes_.data();
  for (std::size_t word = 0; word < state_.size(); ++word) {
    for (int part = 0; part < 8; ++part, out += 8) {
      uint64_t bits, bits_x;
      std::memcpy(&bits, bytes_of[(state_[word] >> (8 * part)) & 255].data(), 8);
      std::memcpy(&bits_x, bytes_of[(state_x_[word] >> (8 * part)) & 255].data(), 8);
      // Bytes hold 0 or 1, so the shift stays inside each byte
      bits |= bits_x << 1;
      std::memcpy(out, &bits, 8);
    }
  }
}

// Gate outputs of 64 flops at a time into next_. Each gate's inputs are
// gathered bit by bit, then every op is worked out on the whole word and its
// mask picks the flops that use it. A flop whose domain does not pulse keeps
// its state.
template <bool WithX>
void Partition::capture_words(const uint64_t (&pulsed)[kChainWords]) {
  const uint8_t* bytes = flop_bytes_.data();
  for (std::size_t word = 0; word < state_.size(); ++word) {
    const uint64_t mask = pulsed[word % kChainWords];
    uint64_t next = state_[word];
    uint64_t next_x = state_x_[word];
    if (mask) {
      const Gate* gate = &gates_[word * 64];
      uint64_t a = 0, b = 0, c = 0, x = 0;
      for (int bit = 0; bit < 64; ++bit) {
        const uint64_t in_a = bytes[gate[bit].in[0]], in_b = bytes[gate[bit].in[1]], in_c = bytes[gate[bit].in[2]];
        if (WithX) {
          a |= (in_a & 1) << bit;
          b |= (in_b & 1) << bit;
          c |= (in_c & 1) << bit;
          x |= ((in_a | in_b | in_c) >> 1) << bit;
        } else {
          a |= in_a << bit;
          b |= in_b << bit;
          c |= in_c << bit;
        }
      }
      const uint64_t* ops = &op_masks_[word * NUM_OPS];
      const uint64_t d = ((a ^ b ^ c) & ops[XOR3]) | (((a & b) ^ c) & ops[AND_XOR]) | (((a | b) ^ c) & ops[OR_XOR]) |
                         (((a & b) | (a & c) | (b & c)) & ops[MAJORITY]) | (((c & b) | (~c & a)) & ops[MUX]);
      next = (next & ~mask) | (d & mask);
      next_x = (next_x & ~mask) | (x & mask);
    }
    next_[word] = next;
    next_x_[word] = next_x;
  }
}

void Partition::capture_edge(bool pulse_a, bool pulse_b) {
  if (!pulse_a && !pulse_b) return;
  rotate_to_head();
  const std::vector<Fold> edge_folds = folds();

  // Flops of each chain word that capture at this edge
  uint64_t pulsed[kChainWords];
  for (int word = 0; word < kChainWords; ++word) {
    pulsed[word] = 0;
    for (int bit = 0; bit < 64; ++bit) {
      const bool in_b = domain_b(word * 64 + bit);
      if (in_b ? pulse_b : pulse_a) pulsed[word] |= uint64_t(1) << bit;
    }
  }
  spread_state();
  if (any_x())
    capture_words<true>(pulsed);
  else
    capture_words<false>(pulsed);

  // Nets and observe points fold into the D value of their flops
  for (const Fold& fold : edge_folds) {
    const uint64_t bit = uint64_t(1) << (fold.flop_id & 63);
    if (!(pulsed[(fold.flop_id >> 6) % kChainWords] & bit)) continue;
    if (fold.value) next_[fold.flop_id >> 6] ^= bit;
    if (fold.is_x) next_x_[fold.flop_id >> 6] |= bit;
  }

  // Faults see the fault-free D value of their flop. The D value is tracked at
  // every edge of the window, so a transition launched by the other domain counts.
  for (std::size_t n = 0; n < config_.faults.size(); ++n) {
    const Fault& fault = config_.faults[n];
    if (fault.net >= 0) continue;
    bool is_x = false;
    bool d = d_value(uint32_t(fault.flop * kNumChains + fault.chain), edge_folds, is_x);
    int last = fault_last_d_[n];
    fault_last_d_[n] = d;
    bool in_b = domain_b(fault.chain);
    if (in_b ? !pulse_b : !pulse_a) continue;
    if (capture_count_ < fault.first_capture || capture_count_ > fault.last_capture) continue;
    bool value_now = d;
    switch (fault.kind) {
      case Fault::STUCK0: value_now = false; break;
      case Fault::STUCK1: value_now = true; break;
      case Fault::SLOW_RISE:
        if (last == 0 && d) value_now = false;
        break;
      case Fault::SLOW_FALL:
        if (last == 1 && !d) value_now = true;
        break;
      case Fault::INVERT: value_now = !d; break;
    }
    const std::size_t word = std::size_t(fault.flop) * kChainWords + (fault.chain >> 6);
    const uint64_t bit = uint64_t(1) << (fault.chain & 63);
    next_[word] = value_now ? next_[word] | bit : next_[word] & ~bit;
  }

  // X sources capture a random value
  for (const XSource& source : config_.xs) {
    bool in_b = domain_b(source.chain);
    if (in_b ? !pulse_b : !pulse_a) continue;
    if (capture_count_ < source.first_capture || capture_count_ > source.last_capture) continue;
    const std::size_t word = std::size_t(source.flop) * kChainWords + (source.chain >> 6);
    const uint64_t bit = uint64_t(1) << (source.chain & 63);
    next_[word] = (next_random() & 1) ? next_[word] | bit : next_[word] & ~bit;
    next_x_[word] |= bit;
  }

  state_.swap(next_);
  state_x_.swap(next_x_);
}

void Partition::end_capture() {
  ++capture_count_;
  for (auto& last : fault_last_d_) last = -1;
}

Bits512 Partition::so() const {
  Bits512 bits;
  const std::size_t first = word_at(0, config_.length - 1);
  for (int word = 0; word < kChainWords; ++word) bits[word] = state_[first + word];
  return bits;
}

Bits512 Partition::so_x() const {
  Bits512 bits;
  const std::size_t first = word_at(0, config_.length - 1);
  for (int word = 0; word < kChainWords; ++word) bits[word] = state_x_[first + word];
  return bits;
}

}  // namespace uvl
