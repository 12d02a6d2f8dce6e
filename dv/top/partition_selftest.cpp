// Partition model against its flop-by-flop reference
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "partition.h"
#include "tests.h"

namespace uvl {

namespace {

uint64_t splitmix(uint64_t& state) {
  uint64_t z = (state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

// Reference capture, one flop at a time on a ring of Bits512 words. It draws
// the same gates from logic_seed and applies nets, faults and X sources in the
// same order as Partition.
class ScalarPartition {
 public:
  explicit ScalarPartition(const PartitionConfig& config) : config_(config) {
    const int flops = config_.length * kNumChains;
    uint64_t random = config_.logic_seed * 0x2545F4914F6CDD1Dull + 7;
    gates_.resize(size_t(flops));
    for (auto& gate : gates_) {
      for (auto& input : gate.in) input = uint32_t(splitmix(random) % uint64_t(flops));
      gate.op = uint8_t(splitmix(random) % 5);
    }
    fault_last_d_.assign(config_.faults.size(), -1);
    reset();
  }

  void reset() {
    state_.assign(size_t(config_.length), Bits512{});
    state_x_.assign(size_t(config_.length), Bits512{});
    head_ = 0;
    capture_count_ = 0;
    for (auto& last : fault_last_d_) last = -1;
    tp_enables_ = 0;
    tp_mode_ = false;
  }

  void set_x_seed(uint64_t seed) { x_random_ = seed ^ 0x5851F42D4C957F2Dull; }

  void set_test_points(uint32_t enables, bool mode) {
    tp_enables_ = enables;
    tp_mode_ = mode;
  }

  void shift(const Bits512& si) {
    const int length = config_.length;
    head_ = (head_ + length - 1) % length;
    state_[size_t(head_)] = si;
    state_x_[size_t(head_)] = Bits512{};
  }

  void capture_edge(bool pulse_a, bool pulse_b) {
    if (!pulse_a && !pulse_b) return;
    const int length = config_.length;
    std::vector<Bits512> next(static_cast<size_t>(length)), next_x(static_cast<size_t>(length));
    const std::vector<Fold> edge_folds = folds();

    for (int index = 0; index < length; ++index) {
      Bits512 word = state_[size_t(slot(index))];
      Bits512 word_x = state_x_[size_t(slot(index))];
      for (int chain = 0; chain < kNumChains; ++chain) {
        if (domain_b(chain) ? !pulse_b : !pulse_a) continue;
        bool is_x = false;
        bool d = evaluate(uint32_t(index * kNumChains + chain), is_x);
        set_bit(word, chain, d);
        set_bit(word_x, chain, is_x);
      }
      next[size_t(index)] = word;
      next_x[size_t(index)] = word_x;
    }

    // Net and observe folds
    for (const Fold& fold : edge_folds) {
      const int chain = int(fold.flop_id % kNumChains);
      const int index = int(fold.flop_id / kNumChains);
      if (domain_b(chain) ? !pulse_b : !pulse_a) continue;
      if (fold.value) next[size_t(index)][chain >> 6] ^= uint64_t(1) << (chain & 63);
      if (fold.is_x) set_bit(next_x[size_t(index)], chain, true);
    }

    // Flop faults
    for (size_t n = 0; n < config_.faults.size(); ++n) {
      const Fault& fault = config_.faults[n];
      if (fault.net >= 0) continue;
      bool is_x = false;
      bool d = d_value(uint32_t(fault.flop * kNumChains + fault.chain), edge_folds, is_x);
      int last = fault_last_d_[n];
      fault_last_d_[n] = d;
      if (domain_b(fault.chain) ? !pulse_b : !pulse_a) continue;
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
      set_bit(next[size_t(fault.flop)], fault.chain, value_now);
    }

    // X sources
    for (const XSource& source : config_.xs) {
      if (domain_b(source.chain) ? !pulse_b : !pulse_a) continue;
      if (capture_count_ < source.first_capture || capture_count_ > source.last_capture) continue;
      set_bit(next[size_t(source.flop)], source.chain, splitmix(x_random_) & 1);
      set_bit(next_x[size_t(source.flop)], source.chain, true);
    }

    head_ = 0;
    state_.swap(next);
    state_x_.swap(next_x);
  }

  void end_capture() {
    ++capture_count_;
    for (auto& last : fault_last_d_) last = -1;
  }

  Bits512 so() const { return state_[size_t(slot(config_.length - 1))]; }
  Bits512 so_x() const { return state_x_[size_t(slot(config_.length - 1))]; }
  int captures() const { return capture_count_; }
  bool flop(int chain, int index) const { return bit_of(state_[size_t(slot(index))], chain); }
  bool flop_x(int chain, int index) const { return bit_of(state_x_[size_t(slot(index))], chain); }

  bool any_x() const {
    for (const auto& word : state_x_)
      for (uint64_t bits : word)
        if (bits) return true;
    return false;
  }

 private:
  struct Gate {
    uint32_t in[3];
    uint8_t op;
  };

  struct Fold {
    uint32_t flop_id;
    bool value;
    bool is_x;
  };

  int slot(int index) const { return (head_ + index) % config_.length; }
  bool domain_b(int chain) const { return chain >= config_.domain_b_first_chain; }
  bool value(uint32_t flop_id) const { return flop(int(flop_id % kNumChains), int(flop_id / kNumChains)); }
  bool value_x(uint32_t flop_id) const { return flop_x(int(flop_id % kNumChains), int(flop_id / kNumChains)); }

  bool evaluate(uint32_t flop_id, bool& is_x) const {
    const Gate& gate = gates_[flop_id];
    bool a = value(gate.in[0]);
    bool b = value(gate.in[1]);
    bool c = value(gate.in[2]);
    is_x = value_x(gate.in[0]) || value_x(gate.in[1]) || value_x(gate.in[2]);
    switch (gate.op) {
      case 0: return a ^ b ^ c;
      case 1: return (a && b) ^ c;
      case 2: return (a || b) ^ c;
      case 3: return (a && b) || (a && c) || (b && c);
      default: return c ? b : a;
    }
  }

  bool position_value(const ChainPosition& position, bool& is_x) const {
    is_x = flop_x(position.chain, position.flop);
    return flop(position.chain, position.flop);
  }

  bool net_value(size_t net, bool& is_x) const {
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

  std::vector<Fold> folds() const {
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

  bool d_value(uint32_t flop_id, const std::vector<Fold>& folds, bool& is_x) const {
    bool d = evaluate(flop_id, is_x);
    for (const Fold& fold : folds) {
      if (fold.flop_id != flop_id) continue;
      d ^= fold.value;
      is_x = is_x || fold.is_x;
    }
    return d;
  }

  PartitionConfig config_;
  std::vector<Gate> gates_;
  std::vector<Bits512> state_;
  std::vector<Bits512> state_x_;
  int head_ = 0;
  int capture_count_ = 0;
  uint64_t x_random_ = 1;
  std::vector<int> fault_last_d_;
  uint32_t tp_enables_ = 0;
  bool tp_mode_ = false;
};

// Random configuration
// Positions come from a small pool, so that nets, points, faults and X sources
// share flops with each other and with the gates' inputs of small partitions.
PartitionConfig random_config(std::mt19937_64& rng) {
  static const int kLengths[] = {1, 2, 3, 5, 8, 13, 16, 40, 200};
  PartitionConfig config;
  config.length = kLengths[rng() % (sizeof kLengths / sizeof kLengths[0])];
  config.logic_seed = rng();
  switch (rng() % 4) {
    case 0: config.domain_b_first_chain = 256; break;
    case 1: config.domain_b_first_chain = int(rng() % 8) * 64; break;
    case 2: config.domain_b_first_chain = rng() % 2 ? 0 : kNumChains; break;
    default: config.domain_b_first_chain = int(rng() % (kNumChains + 1)); break;
  }

  std::vector<ChainPosition> pool(8 + rng() % 24);
  for (auto& position : pool) position = {int(rng() % kNumChains), int(rng() % uint64_t(config.length))};
  auto position = [&]() {
    if (rng() % 4) return pool[rng() % pool.size()];
    return ChainPosition{int(rng() % kNumChains), int(rng() % uint64_t(config.length))};
  };
  auto window = [&](int& first, int& last) {
    first = int(rng() % 4);
    last = rng() % 5 ? first + int(rng() % 6) : 1 << 30;
  };

  const int xs = int(rng() % 7);
  for (int n = 0; n < xs; ++n) {
    const ChainPosition at = position();
    XSource source{at.chain, at.flop, 0, 0};
    window(source.first_capture, source.last_capture);
    config.xs.push_back(source);
  }

  const int nets = int(rng() % 6);
  for (int n = 0; n < nets; ++n) {
    PartitionNet net;
    const int inputs = 1 + int(rng() % 10);
    for (int input = 0; input < inputs; ++input) net.inputs.push_back(position());
    net.target = rng() % 3 ? position() : ChainPosition{-1, 0};
    config.nets.push_back(net);
  }
  if (nets) {
    const int controls = int(rng() % 6);
    for (int n = 0; n < controls; ++n) {
      ControlPoint point;
      point.group = int(rng() % 6);
      point.net = int(rng() % uint64_t(nets));
      point.forced = int(rng() % (config.nets[size_t(point.net)].inputs.size() + 1));
      point.data = rng() % 2 ? position() : ChainPosition{-1, 0};
      config.control_points.push_back(point);
    }
    const int observes = int(rng() % 5);
    for (int n = 0; n < observes; ++n)
      config.observe_points.push_back({int(rng() % 6), int(rng() % uint64_t(nets)), position()});
  }

  const int faults = int(rng() % 9);
  for (int n = 0; n < faults; ++n) {
    const ChainPosition at = position();
    Fault fault{Fault::Kind(rng() % 5), at.chain, at.flop, 0, 0};
    window(fault.first_capture, fault.last_capture);
    if (nets && rng() % 4 == 0) {
      static const Fault::Kind kNetKinds[] = {Fault::STUCK0, Fault::STUCK1, Fault::INVERT};
      fault.kind = kNetKinds[rng() % 3];
      fault.net = int(rng() % uint64_t(nets));
    }
    config.faults.push_back(fault);
  }
  return config;
}

struct Comparison {
  int errors = 0;
  std::string where;

  void expect(bool same, const std::string& what) {
    if (same) return;
    if (++errors <= 10) std::printf("ERROR %s: %s differs from the reference\n", where.c_str(), what.c_str());
  }
};

// Every flop's value and X flag, the scan-out words and the counters
void compare(Comparison& result, const Partition& fast, const ScalarPartition& reference) {
  const int length = fast.length();
  int mismatches = 0;
  std::string first;
  for (int index = 0; index < length; ++index)
    for (int chain = 0; chain < kNumChains; ++chain) {
      if (fast.flop(chain, index) == reference.flop(chain, index) &&
          fast.flop_x(chain, index) == reference.flop_x(chain, index))
        continue;
      if (!mismatches++)
        first = "flop (" + std::to_string(chain) + ", " + std::to_string(index) + ") value " +
                std::to_string(fast.flop(chain, index)) + " X " + std::to_string(fast.flop_x(chain, index));
    }
  result.expect(mismatches == 0, std::to_string(mismatches) + " flops, first " + first);
  result.expect(fast.so() == reference.so() && fast.so_x() == reference.so_x(), "scan-out word");
  result.expect(fast.any_x() == reference.any_x(), "any_x");
  result.expect(fast.captures() == reference.captures(), "capture count");
}

int test_partition_selftest(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  Comparison result;
  constexpr int kConfigs = 160;
  long edges = 0, x_edges = 0, shifts = 0;
  int configs = 0;
  for (int config_index = 0; config_index < kConfigs && result.errors == 0; ++config_index) {
    ++configs;
    const PartitionConfig config = random_config(rng);
    Partition fast(config);
    ScalarPartition reference(config);
    const uint64_t x_seed = rng();
    fast.set_x_seed(x_seed);
    reference.set_x_seed(x_seed);

    // Shift runs of random length, so that captures start from every ring
    // position, then capture trains of random pulses
    const int steps = config.length >= 200 ? 24 : 160;
    for (int step = 0; step < steps && result.errors == 0; ++step) {
      result.where = "configuration " + std::to_string(config_index) + " step " + std::to_string(step);
      const int action = int(rng() % 16);
      if (action < 5) {
        const int count = rng() % 3 ? int(rng() % uint64_t(config.length + 1)) : config.length;
        for (int n = 0; n < count; ++n) {
          Bits512 si;
          for (auto& word : si) word = rng() % 8 ? rng() : (rng() % 2 ? ~uint64_t(0) : 0);
          fast.shift(si);
          reference.shift(si);
          ++shifts;
        }
        compare(result, fast, reference);
      } else if (action < 7) {
        const uint32_t enables = rng() % 3 ? uint32_t(rng()) : uint32_t(rng() % 64);
        const bool mode = rng() % 4 != 0;
        fast.set_test_points(enables, mode);
        reference.set_test_points(enables, mode);
      } else if (action < 13) {
        const int pulses = 1 + int(rng() % 4);
        for (int n = 0; n < pulses && result.errors == 0; ++n) {
          const bool pulse_a = rng() % 3 != 0, pulse_b = rng() % 3 != 0;
          if (fast.any_x()) ++x_edges;
          fast.capture_edge(pulse_a, pulse_b);
          reference.capture_edge(pulse_a, pulse_b);
          ++edges;
          compare(result, fast, reference);
        }
      } else if (action < 15) {
        fast.end_capture();
        reference.end_capture();
        result.expect(fast.captures() == reference.captures(), "capture count");
      } else if (rng() % 4 == 0) {
        fast.reset();
        reference.reset();
        compare(result, fast, reference);
      }
    }
  }
  std::printf("partition against the reference: %d configurations, %ld capture edges (%ld with an X in the state), "
              "%ld shifts\n",
              configs, edges, x_edges, shifts);
  if (x_edges == 0) {
    std::printf("ERROR no capture edge saw an X in the state\n");
    ++result.errors;
  }
  return result.errors;
}

const bool registered = register_tests({{"partition_selftest", test_partition_selftest}});

}  // namespace

}  // namespace uvl
