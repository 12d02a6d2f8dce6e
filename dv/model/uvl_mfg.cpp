// Manufacturing mode: slot frame, tester outputs and compressed patterns
#include <algorithm>
#include <cstddef>
#include <set>
#include <stdexcept>

#include "uvl_model.h"

namespace uvl {

namespace {

bool injects(char kind) { return kind == kSlotWarmUp || kind == kSlotShift; }

uint8_t output_reach(int chain) {
  uint64_t column = 0;
  for (int row : compactor_column(chain)) column |= uint64_t{1} << row;
  return tester_outputs(column);
}

const std::array<uint8_t, kNumChains>& output_columns() {
  static const auto table = [] {
    std::array<uint8_t, kNumChains> reach{};
    for (int chain = 0; chain < kNumChains; chain++) reach[static_cast<size_t>(chain)] = output_reach(chain);
    return reach;
  }();
  return table;
}

uint8_t channels_of(const std::vector<uint8_t>& tester_si, size_t slot) {
  return slot < tester_si.size() ? tester_si[slot] : 0;
}

}  // namespace

// Masks and registers

Bits512 mfg_unload_mask(const MfgConfig& mfg, int run_pattern) {
  Bits512 mask = mfg.mask;
  for (const MfgOverride& entry : mfg.overrides) {
    if (entry.pattern == run_pattern) mask[static_cast<size_t>(entry.group & 0x7)] = entry.mask;
  }
  return mask;
}

std::vector<std::pair<uint32_t, uint32_t>> mfg_register_writes(const MfgConfig& mfg) {
  if (mfg.overrides.size() > static_cast<size_t>(kMfgOverrides))
    throw std::invalid_argument("mfg_register_writes: more than eight overrides");
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  for (uint32_t n = 0; n < 16; n++) {
    writes.emplace_back(0x100 + 4 * n, static_cast<uint32_t>(mfg.mask[n / 2] >> (32 * (n % 2))));
  }
  for (size_t e = 0; e < mfg.overrides.size(); e++) {
    const MfgOverride& entry = mfg.overrides[e];
    const uint32_t base = 0x180 + 16 * static_cast<uint32_t>(e);
    writes.emplace_back(base, static_cast<uint32_t>(entry.pattern & 0xFFF) | (static_cast<uint32_t>(entry.group & 7) << 12));
    writes.emplace_back(base + 4, static_cast<uint32_t>(entry.mask));
    writes.emplace_back(base + 8, static_cast<uint32_t>(entry.mask >> 32));
  }
  writes.emplace_back(0x140, static_cast<uint32_t>(mfg.overrides.size()));
  return writes;
}

// Slot frame

int SlotFrame::shift_slot(int window_index, int shift_index) const {
  for (size_t slot = 0; slot < kind.size(); slot++) {
    if (window[slot] == window_index && shift[slot] == shift_index) return static_cast<int>(slot);
  }
  return -1;
}

SlotFrame mfg_frame(const RunConfig& cfg) {
  const int total = (cfg.interval_last + 1) * (cfg.pattern_last + 1);
  const int k = 1 + cfg.scan_en_part_stages;
  SlotFrame frame;
  frame.capture_slots = capture_distance(cfg.mfg_capture, 1, k) / 4 - 1;
  auto add = [&frame](char kind, int window, int shift) {
    frame.kind.push_back(kind);
    frame.window.push_back(window);
    frame.shift.push_back(shift);
  };

  for (int n = 0; n < kSyncSlots; n++) add(kSlotSync, -1, -1);
  for (int n = 0; n < kWarmUpSlots; n++) add(kSlotWarmUp, -1, -1);
  for (int window = 0; window <= total; window++) {
    for (int shift = 0; shift < cfg.shift_len; shift++) add(kSlotShift, window, shift);
    if (window == total) break;
    for (int n = 0; n < frame.capture_slots; n++) add(kSlotCapture, window, -1);
  }
  for (int n = 0; n < kTesterLatencySlots; n++) add(kSlotTail, -1, -1);
  return frame;
}

namespace {

// Shift slot of (window, shift) without a search, for the solver's loops
int frame_shift_slot(const RunConfig& cfg, const SlotFrame& frame, int window, int shift) {
  return kFirstShiftSlot + window * (cfg.shift_len + frame.capture_slots) + shift;
}

}  // namespace

// Tester outputs

ManufacturingPrediction predict_manufacturing(const RunConfig& cfg, const MfgConfig& mfg, const PartitionConfig& part,
                                              const std::vector<uint8_t>& tester_si) {
  const int total = (cfg.interval_last + 1) * (cfg.pattern_last + 1);
  const int k = 1 + cfg.scan_en_part_stages;

  ManufacturingPrediction prediction;
  prediction.frame = mfg_frame(cfg);
  const SlotFrame& frame = prediction.frame;
  prediction.slot_kind = frame.kind;
  prediction.capture_slots = frame.capture_slots;
  prediction.tester_so.assign(frame.kind.size(), 0);
  prediction.tester_so_x.assign(frame.kind.size(), 0);
  prediction.x_chains.assign(static_cast<size_t>(total), Bits512{});

  Partition partition(part);
  partition.reset();
  partition.set_x_seed(cfg.x_seed);
  const auto schedule = capture_schedule(cfg.mfg_capture, k);
  uint64_t ring = 0;

  for (size_t slot = 0; slot < frame.kind.size(); slot++) {
    const char kind = frame.kind[slot];
    if (kind == kSlotSync) prediction.tester_so[slot] = (slot % 2 == 0) ? 0xA5 : 0x5A;

    if (kind == kSlotShift) {
      const int window = frame.window[slot];
      if (window >= 1) {
        const Bits512 mask = mfg_unload_mask(mfg, window - 1);
        const Bits512 response = partition.so();
        const Bits512 response_x = partition.so_x();
        Bits512 masked{};
        uint8_t x_outputs = 0;
        for (int n = 0; n < kChainGroups; n++) {
          masked[n] = response[n] & ~mask[n];
          prediction.x_chains[static_cast<size_t>(window - 1)][n] |= response_x[n];
        }
        for (int chain = 0; chain < kNumChains; chain++) {
          if (bit_of(response_x, chain) && !bit_of(mask, chain)) x_outputs |= output_columns()[static_cast<size_t>(chain)];
        }
        prediction.tester_so[slot + kTesterLatencySlots] = tester_outputs(compact(masked));
        prediction.tester_so_x[slot + kTesterLatencySlots] = x_outputs;
        if (x_outputs != 0) {
          prediction.x_reached_outputs = true;
          prediction.x_slots.push_back(static_cast<int>(slot) + kTesterLatencySlots);
        }
      }
      partition.shift(phase_shift(ring));

      // The capture follows the window's last shift
      if (frame.shift[slot] == cfg.shift_len - 1 && window < total) {
        partition.set_test_points(cfg.tp_enable, true);
        for (const CapturePulse& pulse : schedule) partition.capture_edge(pulse.pulse_a, pulse.pulse_b);
        partition.end_capture();
      }
    }

    if (injects(kind)) ring = ring_step(ring) ^ injection_bits(channels_of(tester_si, slot));
  }
  return prediction;
}

// Chain loads from the streams alone

std::vector<Bits512> mfg_window_loads(const RunConfig& cfg, const std::vector<uint8_t>& tester_si, int window) {
  const SlotFrame frame = mfg_frame(cfg);
  std::vector<Bits512> loads;
  uint64_t ring = 0;
  for (size_t slot = 0; slot < frame.kind.size(); slot++) {
    if (frame.kind[slot] == kSlotShift && frame.window[slot] == window) loads.push_back(phase_shift(ring));
    if (frame.kind[slot] == kSlotShift && frame.window[slot] > window) break;
    if (injects(frame.kind[slot])) ring = ring_step(ring) ^ injection_bits(channels_of(tester_si, slot));
  }
  return loads;
}

std::vector<std::pair<int, int>> cube_misses(const RunConfig& cfg, const std::vector<TestCube>& cubes,
                                             const std::vector<uint8_t>& tester_si) {
  const SlotFrame frame = mfg_frame(cfg);
  const int length = cfg.shift_len;
  std::vector<std::pair<int, int>> misses;
  uint64_t ring = 0;
  for (size_t slot = 0; slot < frame.kind.size(); slot++) {
    const int window = frame.window[slot];
    if (frame.kind[slot] == kSlotShift && window < static_cast<int>(cubes.size())) {
      const int shift = frame.shift[slot];
      const auto& bits = cubes[static_cast<size_t>(window)].bits;
      for (size_t n = 0; n < bits.size(); n++) {
        if (length - 1 - bits[n].flop != shift) continue;
        if (phase_shifter_bit(ring, bits[n].chain) != bits[n].value) misses.emplace_back(window, static_cast<int>(n));
      }
    }
    if (injects(frame.kind[slot])) ring = ring_step(ring) ^ injection_bits(channels_of(tester_si, slot));
  }
  return misses;
}

// GF(2) solver

namespace {

using Row = std::vector<uint64_t>;
using Equation = GfEquation;

}  // namespace

MfgSolution solve_compressed(const RunConfig& cfg, const std::vector<TestCube>& cubes, uint64_t fill_seed) {
  const int total = (cfg.interval_last + 1) * (cfg.pattern_last + 1);
  const int length = cfg.shift_len;
  const SlotFrame frame = mfg_frame(cfg);
  std::mt19937_64 fill(fill_seed);

  MfgSolution solution;
  solution.tester_si.assign(frame.kind.size(), 0);
  for (auto& slot : solution.tester_si) slot = static_cast<uint8_t>(fill());
  solution.encoded.assign(static_cast<size_t>(total), TestCube{});
  for (int w = 0; w < total && static_cast<size_t>(w) < cubes.size(); w++) {
    for (const CareBit& bit : cubes[static_cast<size_t>(w)].bits) {
      if (bit.flop < 0 || bit.flop >= length || bit.chain < 0 || bit.chain >= kNumChains)
        throw std::invalid_argument("solve_compressed: care bit outside the chains");
    }
    solution.encoded[static_cast<size_t>(w)] = cubes[static_cast<size_t>(w)];
  }

  // Ring before slot `slot` from the fixed injections, and the slots up to it
  uint64_t fixed_ring = 0;
  size_t fixed_upto = 0;
  auto advance_fixed = [&](size_t slot) {
    for (; fixed_upto < slot; fixed_upto++) {
      if (injects(frame.kind[fixed_upto]))
        fixed_ring = ring_step(fixed_ring) ^ injection_bits(solution.tester_si[fixed_upto]);
    }
  };

  // Short windows inject few bits, so the free slots reach back over enough
  // earlier windows for at least 128 variables
  const int back = std::max(1, (128 + 8 * length - 1) / (8 * length));

  for (int w = 0; w < total; w++) {
    // Free slots: from window w - back's first shift (the warm-up when that
    // is window 0 or earlier) up to window w's last shift, whose injection
    // reaches window w + 1 only
    const int first_free = w - back;
    const size_t low = first_free <= 0 ? size_t{kSyncSlots} : static_cast<size_t>(frame_shift_slot(cfg, frame, first_free, 0));
    const size_t high = static_cast<size_t>(frame_shift_slot(cfg, frame, w, length - 1));
    advance_fixed(low);

    std::vector<size_t> free_slots;
    for (size_t slot = low; slot < high; slot++) {
      if (injects(frame.kind[slot])) free_slots.push_back(slot);
    }
    const int variables = 8 * static_cast<int>(free_slots.size());
    const size_t words = static_cast<size_t>(variables + 63) / 64;

    // Symbolic ring from low to high: a constant and one column per variable
    std::vector<uint64_t> columns(static_cast<size_t>(variables), 0);
    uint64_t constant = fixed_ring;
    std::vector<Equation> kept;     // patterns w - back to w - 1
    std::vector<Equation> current;  // pattern w
    size_t next_free = 0;
    for (size_t slot = low; slot <= high; slot++) {
      if (frame.kind[slot] == kSlotShift && frame.window[slot] <= w && frame.window[slot] >= std::max(0, first_free)) {
        const int window = frame.window[slot];
        const int shift = frame.shift[slot];
        for (const CareBit& bit : solution.encoded[static_cast<size_t>(window)].bits) {
          if (length - 1 - bit.flop != shift) continue;
          Equation equation{Row(words, 0), bit.value != phase_shifter_bit(constant, bit.chain)};
          for (int v = 0; v < variables; v++) {
            if (phase_shifter_bit(columns[static_cast<size_t>(v)], bit.chain))
              equation.coefficients[static_cast<size_t>(v) / 64] |= uint64_t{1} << (v % 64);
          }
          (window == w ? current : kept).push_back(equation);
        }
      }
      if (slot < high && injects(frame.kind[slot])) {
        constant = ring_step(constant);
        for (auto& column : columns) column = ring_step(column);
        for (int channel = 0; channel < 8; channel++) {
          columns[8 * next_free + static_cast<size_t>(channel)] = injection_bits(static_cast<uint8_t>(1u << channel));
        }
        next_free++;
      }
    }

    std::vector<Equation> all = kept;
    all.insert(all.end(), current.begin(), current.end());
    std::vector<bool> values;
    if (!solve_gf2(all, variables, fill, values)) {
      solution.unencodable.push_back(w);
      solution.encoded[static_cast<size_t>(w)].bits.clear();
      if (!solve_gf2(kept, variables, fill, values))
        throw std::logic_error("solve_compressed: the earlier patterns' equations became inconsistent");
    } else {
      solution.equations += static_cast<int>(current.size());
    }
    for (size_t n = 0; n < free_slots.size(); n++) {
      uint8_t channels = 0;
      for (int channel = 0; channel < 8; channel++) {
        if (values[8 * n + static_cast<size_t>(channel)]) channels |= static_cast<uint8_t>(1u << channel);
      }
      solution.tester_si[free_slots[n]] = channels;
    }
  }
  return solution;
}

// Cubes

TestCube random_cube(int shift_len, int care_bits, std::mt19937_64& rng) {
  TestCube cube;
  std::set<std::pair<int, int>> used;
  care_bits = std::min(care_bits, shift_len * kNumChains);
  while (static_cast<int>(cube.bits.size()) < care_bits) {
    const int chain = static_cast<int>(rng() % kNumChains);
    const int flop = static_cast<int>(rng() % static_cast<uint64_t>(shift_len));
    if (!used.insert({chain, flop}).second) continue;
    cube.bits.push_back(CareBit{chain, flop, static_cast<bool>(rng() & 1u)});
  }
  return cube;
}

namespace {

uint64_t splitmix(uint64_t& state) {
  uint64_t z = (state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

}  // namespace

// The partition model draws each gate's three inputs and its operation from
// logic_seed in flop id order. The model self-test checks this copy against
// captures of the partition model itself.
FlopFanin partition_fanin(const PartitionConfig& part, int chain, int flop) {
  const uint64_t flops = static_cast<uint64_t>(part.length) * kNumChains;
  const uint64_t target = static_cast<uint64_t>(flop) * kNumChains + static_cast<uint64_t>(chain);
  uint64_t random = part.logic_seed * 0x2545F4914F6CDD1Dull + 7;
  FlopFanin fanin{};
  for (uint64_t id = 0; id <= target; id++) {
    uint64_t inputs[3];
    for (auto& input : inputs) input = splitmix(random) % flops;
    const int op = static_cast<int>(splitmix(random) % 5);
    if (id != target) continue;
    for (int n = 0; n < 3; n++) {
      fanin.chain[n] = static_cast<int>(inputs[n] % kNumChains);
      fanin.flop[n] = static_cast<int>(inputs[n] / kNumChains);
    }
    fanin.op = op;
  }
  return fanin;
}

bool partition_gate(int op, bool a, bool b, bool c) {
  switch (op) {
    case 0:
      return a ^ b ^ c;
    case 1:
      return (a && b) ^ c;
    case 2:
      return (a || b) ^ c;
    case 3:
      return (a && b) || (a && c) || (b && c);
    default:
      return c ? b : a;
  }
}

TestCube fault_cube(const PartitionConfig& part, const Fault& fault, std::mt19937_64& rng) {
  TestCube cube;
  if (fault.kind != Fault::STUCK0 && fault.kind != Fault::STUCK1) return cube;
  const bool wanted = fault.kind == Fault::STUCK0;
  const FlopFanin fanin = partition_fanin(part, fault.chain, fault.flop);

  const int start = static_cast<int>(rng() % 8);
  for (int n = 0; n < 8; n++) {
    const int assignment = (start + n) % 8;
    bool value[3];
    for (int input = 0; input < 3; input++) value[input] = (assignment >> input) & 1;

    // One flop feeding two inputs must get one value
    bool consistent = true;
    for (int x = 0; x < 3; x++) {
      for (int y = x + 1; y < 3; y++) {
        if (fanin.chain[x] == fanin.chain[y] && fanin.flop[x] == fanin.flop[y] && value[x] != value[y]) consistent = false;
      }
    }
    if (!consistent || partition_gate(fanin.op, value[0], value[1], value[2]) != wanted) continue;

    std::set<std::pair<int, int>> used;
    for (int input = 0; input < 3; input++) {
      if (used.insert({fanin.chain[input], fanin.flop[input]}).second)
        cube.bits.push_back(CareBit{fanin.chain[input], fanin.flop[input], value[input]});
    }
    return cube;
  }
  return cube;
}

}  // namespace uvl
