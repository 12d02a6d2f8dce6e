// Partition model
#include "partition.h"

#include <cstddef>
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
  state_.assign(config_.length, Bits512{});
  state_x_.assign(config_.length, Bits512{});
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

bool Partition::value(uint32_t flop_id) const {
  return bit_of(state_[slot(int(flop_id / kNumChains))], int(flop_id % kNumChains));
}

bool Partition::value_x(uint32_t flop_id) const {
  return bit_of(state_x_[slot(int(flop_id / kNumChains))], int(flop_id % kNumChains));
}

bool Partition::flop(int chain, int index) const { return bit_of(state_[slot(index)], chain); }

bool Partition::flop_x(int chain, int index) const { return bit_of(state_x_[slot(index)], chain); }

bool Partition::any_x() const {
  for (const auto& word : state_x_)
    for (uint64_t bits : word)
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
  state_[head_] = si;
  state_x_[head_] = Bits512{};
}

void Partition::capture_edge(bool pulse_a, bool pulse_b) {
  if (!pulse_a && !pulse_b) return;
  const int length = config_.length;
  const int first_b = config_.domain_b_first_chain;
  std::vector<Bits512> next(length), next_x(length);
  const std::vector<Fold> edge_folds = folds();

  for (int index = 0; index < length; ++index) {
    Bits512 word = state_[slot(index)];
    Bits512 word_x = state_x_[slot(index)];
    for (int chain = 0; chain < kNumChains; ++chain) {
      bool in_b = chain >= first_b;
      if (in_b ? !pulse_b : !pulse_a) continue;
      bool is_x = false;
      bool d = evaluate(uint32_t(index * kNumChains + chain), is_x);
      set_bit(word, chain, d);
      set_bit(word_x, chain, is_x);
    }
    next[index] = word;
    next_x[index] = word_x;
  }

  // Nets and observe points fold into the D value of their flops
  for (const Fold& fold : edge_folds) {
    const int chain = int(fold.flop_id % kNumChains);
    const int index = int(fold.flop_id / kNumChains);
    if (domain_b(chain) ? !pulse_b : !pulse_a) continue;
    if (fold.value) next[index][chain >> 6] ^= uint64_t(1) << (chain & 63);
    if (fold.is_x) set_bit(next_x[index], chain, true);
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
    set_bit(next[fault.flop], fault.chain, value_now);
  }

  // X sources capture a random value
  for (const XSource& source : config_.xs) {
    bool in_b = domain_b(source.chain);
    if (in_b ? !pulse_b : !pulse_a) continue;
    if (capture_count_ < source.first_capture || capture_count_ > source.last_capture) continue;
    set_bit(next[source.flop], source.chain, next_random() & 1);
    set_bit(next_x[source.flop], source.chain, true);
  }

  head_ = 0;
  state_.swap(next);
  state_x_.swap(next_x);
}

void Partition::end_capture() {
  ++capture_count_;
  for (auto& last : fault_last_d_) last = -1;
}

Bits512 Partition::so() const { return state_[slot(config_.length - 1)]; }

Bits512 Partition::so_x() const { return state_x_[slot(config_.length - 1)]; }

}  // namespace uvl
