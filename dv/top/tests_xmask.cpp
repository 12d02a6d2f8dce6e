// Per-pattern X-mask overrides at the top level
#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <tuple>

#include "tests.h"

namespace uvl {

namespace {

// An X source captured into one chain for a run of consecutive patterns
struct XAt {
  int interval;
  int pattern;
  int chain;
  int flop;
  int patterns = 1;
};

struct OverrideCase {
  int length = 16;
  int intervals = 3;
  int patterns = 4;
  std::vector<XAt> xs;
  int decoys = 6;          // entries on patterns and groups that carry no X
  int table_latency = 0;   // OTP latency of every override table word, 0 for the default
};

// Both domains pulse once on the same edge (B first, stagger 0), so a captured
// X stays in its own chain: a later pulse would carry it into other chains
// through the next-state function.
const CaptureCfg kSingleEdge{1, 1, true, 0};

using EntryKey = std::tuple<int, int, int>;  // interval, pattern, group

RunSpec override_spec(const OverrideCase& c, std::mt19937_64& rng, uint64_t seed,
                      std::set<EntryKey>& x_entries) {
  RunSpec spec = basic_spec(c.length, c.intervals, c.patterns, seed);
  for (const XAt& x : c.xs) {
    int first = x.interval * c.patterns + x.pattern;
    spec.part.xs.push_back({x.chain, x.flop, first, first + x.patterns - 1});
  }
  spec.records.resize(size_t(c.intervals));
  for (int i = 0; i < c.intervals; ++i) {
    spec.records[size_t(i)].index = i;
    spec.records[size_t(i)].seed = rng() | 1;
    spec.records[size_t(i)].cap = kSingleEdge;
  }
  make_records(spec, rng, false, 4);

  // The base masks leave every X chain open
  for (auto& record : spec.records)
    for (const XAt& x : c.xs) set_bit(record.mask, x.chain, false);

  // One entry per pattern and group that carries an X, masking its X chains
  // on top of the base word
  std::map<EntryKey, uint64_t> words;
  for (const XAt& x : c.xs)
    for (int k = 0; k < x.patterns; ++k) {
      int run_pattern = x.interval * c.patterns + x.pattern + k;
      int interval = run_pattern / c.patterns, group = x.chain / 64;
      EntryKey key{interval, run_pattern % c.patterns, group};
      auto found = words.find(key);
      uint64_t word = found == words.end() ? spec.records[size_t(interval)].mask[size_t(group)]
                                           : found->second;
      words[key] = word | uint64_t(1) << (x.chain % 64);
      x_entries.insert(key);
    }
  for (int n = 0, tries = 0; n < c.decoys && tries < 1000; ++tries) {
    EntryKey key{int(rng() % uint64_t(c.intervals)), int(rng() % uint64_t(c.patterns)),
                 int(rng() % kChainGroups)};
    if (words.count(key)) continue;
    words[key] = rng() & rng();
    ++n;
  }
  for (auto& [key, word] : words) {
    OverrideEntry entry;
    entry.pattern = std::get<1>(key);
    entry.group = std::get<2>(key);
    entry.mask = word;
    spec.records[size_t(std::get<0>(key))].overrides.push_back(entry);
  }
  place_tables(spec.records);
  good_signatures(spec.cfg, spec.records, spec.part);
  return spec;
}

// Without the X entries the model must see an X reach the MISR, so the
// overrides are what keeps the signatures clean
void expect_overrides_needed(Harness& h, const RunSpec& spec, const std::set<EntryKey>& x_entries) {
  std::vector<IntervalRecord> records = spec.records;
  for (size_t i = 0; i < records.size(); ++i) {
    auto& entries = records[i].overrides;
    entries.erase(std::remove_if(entries.begin(), entries.end(),
                                 [&](const OverrideEntry& entry) {
                                   return x_entries.count(EntryKey{int(i), entry.pattern,
                                                                   entry.group}) > 0;
                                 }),
                  entries.end());
  }
  place_tables(records);
  if (!predict(spec.cfg, records, spec.part).x_reached_misr)
    h.error("test setup: the X sources reach the MISR even without their overrides");
}

int run_override_case(const TestContext& t, const OverrideCase& c) {
  std::mt19937_64 rng(t.seed);
  std::set<EntryKey> x_entries;
  RunSpec spec = override_spec(c, rng, t.seed, x_entries);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  expect_overrides_needed(h, spec, x_entries);
  for (size_t i = 0; i < spec.records.size(); ++i)
    std::printf("interval %zu: %zu override entries at 0x%04x\n", i,
                spec.records[i].overrides.size(), spec.records[i].override_addr);

  // Short windows with many entries may wait for the OTP even at full speed,
  // so every case allows waits, but only before a window's first shift
  h.strict_timing = false;
  h.record_shift_windows = true;
  for (const auto& record : spec.records)
    for (int word = 0; c.table_latency && word < 2 * record.override_count; ++word)
      h.otp.latency_of[record.override_addr + uint32_t(word)] = c.table_latency;
  RunPrediction p = run_and_check(h, spec);
  expect_eq(h, "model result", p.result, kResultPass);

  int windows = c.intervals * c.patterns + 1;
  expect_eq(h, "shift pulses", h.shifts_this_run, uint64_t(windows) * uint64_t(c.length));
  expect_eq(h, "windows", h.shift_windows.size(), uint64_t(windows));
  for (size_t w = 0; w < h.shift_windows.size(); ++w) {
    const ShiftWindow& window = h.shift_windows[w];
    if (window.last_shift_cycle - window.first_shift_cycle != 4ull * uint64_t(window.shifts - 1))
      h.error("window " + std::to_string(w) + " paused between its shifts");
  }
  long long nominal = 0;
  for (int w = 0; w < windows; ++w) {
    nominal += 4LL * (c.length - 1);
    if (w + 1 < windows) nominal += capture_distance(kSingleEdge, 0, kScanEnK);
  }
  long long span = (long long)(h.last_shift_cycle - h.first_shift_cycle);
  std::printf("first to last shift %lld cycles, %lld without waits\n", span, nominal);
  if (c.table_latency && span <= nominal) h.error("no window waited for its late override entries");
  return h.errors();
}

// The first and the last pattern of an interval, in chains of both domains
int test_xmask_ovr_first_last(const TestContext& t) {
  OverrideCase c;
  c.xs = {{1, 0, 40, 5}, {1, 3, 300, 11}, {0, 0, 130, 15}, {2, 3, 477, 2}};
  return run_override_case(t, c);
}

// One chain with an X on three consecutive patterns, and a neighbour on two
int test_xmask_ovr_consecutive(const TestContext& t) {
  OverrideCase c;
  c.patterns = 6;
  c.xs = {{0, 1, 201, 7, 3}, {1, 2, 202, 0, 2}};
  return run_override_case(t, c);
}

// The last pattern of an interval is unloaded in the next interval's first
// window under its own interval's override, never the next one's
int test_xmask_ovr_boundary(const TestContext& t) {
  OverrideCase c;
  c.xs = {{0, 3, 77, 9}, {1, 3, 77, 9}, {1, 3, 390, 3}};
  c.decoys = 0;
  return run_override_case(t, c);
}

// Eight entries on one pattern, one per group
int test_xmask_ovr_multi(const TestContext& t) {
  OverrideCase c;
  c.intervals = 2;
  for (int group = 0; group < kChainGroups; ++group)
    c.xs.push_back({1, 2, 64 * group + 5 * group + 1, group});
  c.xs.push_back({1, 2, 64 * 3 + 50, 4});
  return run_override_case(t, c);
}

// Override words answered slowly: the windows wait and the data is unchanged
int test_xmask_ovr_late(const TestContext& t) {
  OverrideCase c;
  c.xs = {{0, 1, 12, 3}, {1, 0, 333, 8}, {1, 3, 500, 1}, {2, 2, 64, 0}};
  c.table_latency = 150;
  return run_override_case(t, c);
}

// ABORT while a window waits before its first shift for late override
// entries, with a table read outstanding
int test_xmask_abort_override_wait(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  OverrideCase c;
  c.xs = {{1, 2, 333, 8}};
  c.decoys = 0;
  std::set<EntryKey> x_entries;
  RunSpec spec = override_spec(c, rng, t.seed, x_entries);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  const IntervalRecord& record = spec.records[1];
  const uint32_t table_end = record.override_addr + 2 * uint32_t(record.override_count);
  for (uint32_t word = record.override_addr; word < table_end; ++word) h.otp.latency_of[word] = 400;
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  start(h);

  auto table_read = [&] {
    return h.otp.busy && h.otp.pending_addr >= record.override_addr &&
           h.otp.pending_addr < table_end;
  };
  if (!h.wait_for([&] { return table_read() && h.cycle() > h.last_shift_cycle + 60; }, 40000,
                  "a window waiting for its override entries"))
    return h.errors();
  uint64_t shifts = h.shifts_this_run;
  if (h.apb(true, kRegCtrl, kCtrlAbort).slverr) h.error("ABORT refused");
  uint64_t abort_cycle = h.cycle();
  if (h.wait_for([&] { return h.rh_req(); }, 1000, "rh_req after ABORT")) {
    long long cycles = (long long)(h.cycle() - abort_cycle);
    std::printf("abort to rh_req %lld cycles, %llu shifts\n", cycles, (unsigned long long)shifts);
    metric("abort_to_rh_req_cycles", cycles);
    if (cycles > 256) h.error("abort to rh_req over 256 cycles");
  }
  expect_stopped_run(h, StopExpect{kResultAborted, kCauseAbort});
  expect_eq(h, "shift pulses after the ABORT", h.shifts_this_run, shifts);
  return h.errors();
}

// A broken table in the prefetched record of interval 1 is a bad record
int run_broken_table(const TestContext& t, TableFault fault) {
  std::mt19937_64 rng(t.seed);
  OverrideCase c;
  c.xs = {{0, 1, 12, 3}};
  std::set<EntryKey> x_entries;
  RunSpec spec = override_spec(c, rng, t.seed, x_entries);
  break_override_table(spec.records[1], fault, spec.cfg.pattern_last, rng);
  place_tables(spec.records);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  if (bad_override_entry(spec.records[1], spec.cfg.pattern_last) < 0)
    h.error("test setup: the model finds the broken table good");
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  expect_eq(h, "model bad table interval", p.bad_table_interval, 1);

  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  StopExpect stop{kResultBistFault, kCauseBadRecordField};
  stop.max_cycles = 200000;
  expect_stopped_run(h, stop);
  return h.errors();
}

int test_xmask_table_unsorted(const TestContext& t) {
  return run_broken_table(t, TableFault::kUnsorted);
}
int test_xmask_table_duplicate(const TestContext& t) {
  return run_broken_table(t, TableFault::kDuplicateGroup);
}
int test_xmask_table_beyond_last(const TestContext& t) {
  return run_broken_table(t, TableFault::kPatternBeyondLast);
}
int test_xmask_table_stray(const TestContext& t) {
  return run_broken_table(t, TableFault::kStrayBits);
}

const bool registered = register_tests({
    {"xmask_ovr_first_last", test_xmask_ovr_first_last},
    {"xmask_ovr_consecutive", test_xmask_ovr_consecutive},
    {"xmask_ovr_boundary", test_xmask_ovr_boundary},
    {"xmask_ovr_multi", test_xmask_ovr_multi},
    {"xmask_ovr_late", test_xmask_ovr_late},
    {"xmask_abort_override_wait", test_xmask_abort_override_wait},
    {"xmask_table_unsorted", test_xmask_table_unsorted},
    {"xmask_table_duplicate", test_xmask_table_duplicate},
    {"xmask_table_beyond_last", test_xmask_table_beyond_last},
    {"xmask_table_stray", test_xmask_table_stray},
});

}  // namespace

}  // namespace uvl
