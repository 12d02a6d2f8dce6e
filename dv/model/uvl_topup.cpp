// Top-up intervals: chain loads, misses and the seed and stream solver
#include <algorithm>
#include <cstddef>
#include <stdexcept>

#include "uvl_model.h"

namespace uvl {

std::vector<std::vector<Bits512>> topup_loads(const RunConfig& cfg, const IntervalRecord& record) {
  const int patterns = cfg.pattern_last + 1;
  std::vector<std::vector<Bits512>> loads(static_cast<size_t>(patterns));
  uint64_t ring = record.seed;
  for (int p = 0; p < patterns; p++) {
    for (int k = 0; k < cfg.shift_len; k++) {
      if (p < record.topup_patterns) {
        ring = ring_step(ring) ^ injection_bits(stream_slot_bits(record, p * cfg.shift_len + k));
        loads[static_cast<size_t>(p)].push_back(phase_shift(ring));
      } else {
        loads[static_cast<size_t>(p)].push_back(phase_shift(ring));
        ring = ring_step(ring);
      }
    }
  }
  return loads;
}

std::vector<std::pair<int, int>> topup_misses(const RunConfig& cfg, const IntervalRecord& record,
                                              const std::vector<TestCube>& cubes) {
  const auto loads = topup_loads(cfg, record);
  std::vector<std::pair<int, int>> misses;
  for (size_t p = 0; p < cubes.size() && p < loads.size(); p++) {
    const auto& bits = cubes[p].bits;
    for (size_t n = 0; n < bits.size(); n++) {
      const Bits512& si = loads[p][static_cast<size_t>(cfg.shift_len - 1 - bits[n].flop)];
      if (bit_of(si, bits[n].chain) != bits[n].value) misses.emplace_back(static_cast<int>(p), static_cast<int>(n));
    }
  }
  return misses;
}

void apply_topup(IntervalRecord& record, const TopupSolution& solution) {
  record.seed = solution.seed;
  record.topup_patterns = solution.patterns;
  record.topup_channels = solution.channels;
  record.stream = solution.stream;
  record.stream_len = -1;
  record.low_toggle = 0;
}

// OTP rate

int stream_words_per_window(int channels, int shift_len) { return (shift_len * channels + 63) / 64; }

int topup_rate_cycles(int channels, bool overrides_and_diag) {
  // Shortest window: L - 1 slots of 4 cycles and the shortest capture
  const int window = 4 * (kMaxShiftLen - 1) + capture_distance(CaptureCfg{}, 0, 2);
  // Words per window in 64ths: 200C/64 stream words and 17 table words
  const int sixty_fourths = kMaxShiftLen * channels + (overrides_and_diag ? 64 * 17 : 0);
  return window * 64 / sixty_fourths;
}

// Solver

namespace {

// Equations of one cube: variables 0 to 63 are SEED, variable 64 + b stream
// bit b. The ring is followed symbolically, one 64-bit column per variable.
class TopupSystem {
 public:
  TopupSystem(const RunConfig& cfg, int patterns, int channels)
      : length_(cfg.shift_len), channels_(channels), patterns_(patterns) {
    variables_ = 64 + patterns * length_ * channels;
    words_ = static_cast<size_t>(variables_ + 63) / 64;
  }

  int variables() const { return variables_; }

  // Equations of every cube, cube p at pattern p
  std::vector<std::vector<GfEquation>> equations(const std::vector<TestCube>& cubes) const {
    std::vector<std::vector<GfEquation>> of_cube(cubes.size());
    std::vector<uint64_t> columns(static_cast<size_t>(variables_), 0);
    for (int n = 0; n < 64; n++) columns[static_cast<size_t>(n)] = uint64_t{1} << n;
    int injected = 64;
    for (int p = 0; p < patterns_; p++) {
      for (int k = 0; k < length_; k++) {
        for (int v = 0; v < injected; v++) columns[static_cast<size_t>(v)] = ring_step(columns[static_cast<size_t>(v)]);
        for (int c = 0; c < channels_; c++) columns[static_cast<size_t>(injected++)] = injection_bits(uint8_t(1u << c));
        if (static_cast<size_t>(p) >= cubes.size()) continue;
        for (const CareBit& bit : cubes[static_cast<size_t>(p)].bits) {
          if (length_ - 1 - bit.flop != k) continue;
          GfEquation equation{std::vector<uint64_t>(words_, 0), bit.value};
          for (int v = 0; v < injected; v++) {
            if (phase_shifter_bit(columns[static_cast<size_t>(v)], bit.chain))
              equation.coefficients[static_cast<size_t>(v) / 64] |= uint64_t{1} << (v % 64);
          }
          of_cube[static_cast<size_t>(p)].push_back(std::move(equation));
        }
      }
    }
    return of_cube;
  }

 private:
  int length_;
  int channels_;
  int patterns_;
  int variables_ = 64;
  size_t words_ = 1;
};

bool solve_cubes(const RunConfig& cfg, const std::vector<TestCube>& cubes, int channels, uint64_t fill_seed,
                 bool leave_out, TopupSolution& solution) {
  const int patterns = static_cast<int>(cubes.size());
  const TopupSystem system(cfg, patterns, channels);
  const auto of_cube = system.equations(cubes);
  std::mt19937_64 fill(fill_seed);
  std::vector<bool> values;

  std::vector<GfEquation> accepted;
  solution = TopupSolution{};
  solution.patterns = patterns;
  solution.channels = channels;
  solution.encoded.assign(cubes.size(), TestCube{});
  for (size_t p = 0; p < cubes.size(); p++) accepted.insert(accepted.end(), of_cube[p].begin(), of_cube[p].end());
  if (solve_gf2(accepted, system.variables(), fill, values)) {
    solution.encoded = cubes;
    solution.equations = static_cast<int>(accepted.size());
  } else if (!leave_out) {
    return false;
  } else {
    // Cube by cube, keeping those that stay consistent with the ones before
    accepted.clear();
    for (size_t p = 0; p < cubes.size(); p++) {
      std::vector<GfEquation> trial = accepted;
      trial.insert(trial.end(), of_cube[p].begin(), of_cube[p].end());
      std::mt19937_64 scratch(fill_seed);
      if (solve_gf2(trial, system.variables(), scratch, values)) {
        accepted = std::move(trial);
        solution.encoded[p] = cubes[p];
      } else {
        solution.left_out.push_back(static_cast<int>(p));
      }
    }
    solution.equations = static_cast<int>(accepted.size());
    fill.seed(fill_seed);
    if (!solve_gf2(accepted, system.variables(), fill, values))
      throw std::logic_error("solve_topup: the accepted cubes became inconsistent");
  }

  for (int n = 0; n < 64; n++) {
    if (values[static_cast<size_t>(n)]) solution.seed |= uint64_t{1} << n;
  }
  const int bits = patterns * cfg.shift_len * channels;
  solution.stream.assign(static_cast<size_t>(stream_words_needed(patterns, cfg.shift_len, channels)), 0);
  for (int b = 0; b < bits; b++) {
    if (values[static_cast<size_t>(64 + b)]) solution.stream[static_cast<size_t>(b / 64)] |= uint64_t{1} << (b % 64);
  }
  return true;
}

}  // namespace

TopupSolution solve_topup(const RunConfig& cfg, const std::vector<TestCube>& cubes, uint64_t fill_seed, int channels,
                          bool split) {
  if (cubes.empty() || static_cast<int>(cubes.size()) > cfg.pattern_last + 1)
    throw std::invalid_argument("solve_topup: one cube per pattern, 1 to P of them");
  for (const TestCube& cube : cubes) {
    for (const CareBit& bit : cube.bits) {
      if (bit.flop < 0 || bit.flop >= cfg.shift_len || bit.chain < 0 || bit.chain >= kNumChains)
        throw std::invalid_argument("solve_topup: care bit outside the chains");
    }
  }
  if (channels != 0 && channels != 1 && channels != 2 && channels != 4 && channels != 8)
    throw std::invalid_argument("solve_topup: C is 1, 2, 4 or 8");

  TopupSolution solution;
  std::vector<int> tried = channels ? std::vector<int>{channels} : std::vector<int>{1, 2, 4, 8};
  for (int c : tried) {
    if (c != tried.back() && !solve_cubes(cfg, cubes, c, fill_seed, false, solution)) continue;
    if (c == tried.back()) solve_cubes(cfg, cubes, c, fill_seed, true, solution);
    break;
  }
  for (size_t p = 0; p < cubes.size(); p++) solution.source.push_back(static_cast<int>(p));
  if (!split || solution.left_out.empty()) return solution;

  // Halve each left-out cube into its own pattern and a new one at the end,
  // while D stays within P, and solve again at the same C
  std::vector<TestCube> layout = cubes;
  std::vector<int> source = solution.source;
  for (int p : solution.left_out) {
    const TestCube& cube = cubes[static_cast<size_t>(p)];
    if (static_cast<int>(layout.size()) > cfg.pattern_last || cube.bits.size() < 2) continue;
    const auto middle = cube.bits.begin() + static_cast<std::ptrdiff_t>(cube.bits.size() / 2);
    layout[static_cast<size_t>(p)].bits.assign(cube.bits.begin(), middle);
    layout.push_back(TestCube{std::vector<CareBit>(middle, cube.bits.end())});
    source.push_back(p);
  }
  if (layout.size() == cubes.size()) return solution;
  solve_cubes(cfg, layout, solution.channels, fill_seed, true, solution);
  solution.source = source;
  return solution;
}

}  // namespace uvl
