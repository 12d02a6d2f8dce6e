// Low-toggle shift at the top level
#include <cstdio>

#include "tests.h"

namespace uvl {

namespace {

// The selection as the specification words it, kept apart from the model's
uint8_t selection_from_spec(int interval, int pattern, int share) {
  uint8_t selector = uint8_t(0x80 | interval);
  for (int p = 0; p < pattern; ++p)
    selector = uint8_t((selector << 1) ^ ((selector & 0x80) ? 0x1D : 0));
  uint8_t groups = 0;
  for (int k = 0; k < share; ++k) groups |= uint8_t(1u << (((selector & 7) + k) % 8));
  return groups;
}

std::string group_list(uint8_t groups) {
  std::string text;
  for (int group = 0; group < kChainGroups; ++group)
    if (groups >> group & 1) text += (text.empty() ? "" : ",") + std::to_string(group);
  return text.empty() ? "none" : text;
}

// Eight intervals with shares 0 to 7. Every load window is checked shift by
// shift against the ring and phase shifter with the held groups frozen at
// their shift-0 value, and the groups that stayed constant must be exactly
// the held ones.
int test_low_toggle(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int intervals = 8, patterns = 5;
  int length = 8 + int(rng() % 17);
  RunSpec spec = basic_spec(length, intervals, patterns, t.seed);
  spec.records.resize(intervals);
  for (int i = 0; i < intervals; ++i) {
    spec.records[size_t(i)].index = i;
    spec.records[size_t(i)].seed = rng() | 1;
    spec.records[size_t(i)].cap = random_capture(rng);
    spec.records[size_t(i)].low_toggle = i;
  }
  make_records(spec, rng, false);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  std::printf("shift length %d\n", length);

  // Worked example of the specification, then the model against it
  const uint8_t example[3] = {0x18, 0x18, 0xC0};
  for (int p = 0; p < 3; ++p)
    expect_eq(h, "specification example, interval 3 share 2", selection_from_spec(3, p, 2),
              example[p]);
  for (int i = 0; i < intervals; ++i)
    for (int p = 0; p < patterns; ++p)
      expect_eq(h, "model held groups", held_groups(i, p, i), selection_from_spec(i, p, i));

  h.record_shift_windows = true;
  RunPrediction p = run_and_check(h, spec);
  expect_eq(h, "model result", p.result, kResultPass);
  expect_shift_span(h, spec);
  expect_eq(h, "windows", h.shift_windows.size(), uint64_t(intervals * patterns + 1));

  for (int i = 0; i < intervals; ++i) {
    uint64_t ring = spec.records[size_t(i)].seed;
    uint64_t toggles = 0, shifts = 0;
    for (int pattern = 0; pattern < patterns; ++pattern) {
      size_t w = size_t(i * patterns + pattern);
      if (w >= h.shift_windows.size()) break;
      const ShiftWindow& window = h.shift_windows[w];
      uint8_t held = selection_from_spec(i, pattern, i);
      if (window.constant_groups() != held)
        h.error("window " + std::to_string(w) + ": groups " + group_list(window.constant_groups()) +
                " constant, expected " + group_list(held));
      Bits512 first{};
      bool reported = false;
      for (int k = 0; k < length; ++k) {
        Bits512 expected = phase_shift(ring);
        ring = ring_step(ring);
        if (k == 0) first = expected;
        for (int group = 0; group < kChainGroups; ++group)
          if (held >> group & 1) expected[size_t(group)] = first[size_t(group)];
        if (size_t(k) >= window.inputs.size()) continue;
        if (window.inputs[size_t(k)] != expected && !reported) {
          h.error("window " + std::to_string(w) + " shift " + std::to_string(k) +
                  ": chain_si differs from the ring with groups " + group_list(held) + " held");
          reported = true;
        }
        if (k) toggles += uint64_t(window.toggles[size_t(k)]), ++shifts;
      }
    }
    std::printf("share %d: %.1f chain_si transitions per shift\n", i,
                shifts ? double(toggles) / double(shifts) : 0.0);
  }
  return h.errors();
}

const bool registered = register_tests({
    {"low_toggle", test_low_toggle},
});

}  // namespace

}  // namespace uvl
