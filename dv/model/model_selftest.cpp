// Reference model checks against hand-worked examples
#include <algorithm>
#include <cinttypes>
#include <map>
#include <cstdio>
#include <random>
#include <set>
#include <string>

#include "tester.h"
#include "uvl_model.h"
#include "uvl_tables.h"

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const std::string& name) {
  if (condition) {
    passed++;
  } else {
    failed++;
    std::printf("FAIL  %s\n", name.c_str());
  }
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "%016" PRIx64, value);
  return text;
}

// Phase-shifter output straight from the constant table
bool table_bit(uint64_t ring, int chain) {
  const auto& taps = uvl_tables::kPhaseShifterTaps[chain];
  return ((ring >> taps[0]) ^ (ring >> taps[1]) ^ (ring >> taps[2])) & 1u;
}

uint64_t column_mask(int chain) {
  uint64_t mask = 0;
  for (int row : uvl::compactor_column(chain)) mask |= uint64_t{1} << row;
  return mask;
}

// Phase shifter and compactor tables

void check_tables() {
  // Every ring bit alone drives exactly the chains that tap it
  bool single_bits = true;
  for (int ring_bit = 0; ring_bit < 64; ring_bit++) {
    const uvl::Bits512 single = uvl::phase_shift(uint64_t{1} << ring_bit);
    for (int chain = 0; chain < uvl::kNumChains; chain++) {
      const auto& taps = uvl_tables::kPhaseShifterTaps[chain];
      const bool tapped = taps[0] == ring_bit || taps[1] == ring_bit || taps[2] == ring_bit;
      single_bits &= uvl::bit_of(single, chain) == tapped;
    }
  }
  check(single_bits, "phase shifter output for each single ring bit");

  std::set<uint64_t> triples;
  bool three_distinct = true;
  for (int chain = 0; chain < uvl::kNumChains; chain++) {
    uint64_t taps = 0;
    for (int tap : uvl::phase_shifter_taps(chain)) taps |= uint64_t{1} << tap;
    three_distinct &= __builtin_popcountll(taps) == 3;
    triples.insert(taps);
  }
  check(three_distinct, "every phase shifter triple has three distinct bits");
  check(triples.size() == uvl::kNumChains, "phase shifter triples distinct");

  std::set<uint64_t> columns;
  bool weight_three = true;
  bool tester_fanout = true;
  bool single_chain = true;
  for (int chain = 0; chain < uvl::kNumChains; chain++) {
    const uint64_t mask = column_mask(chain);
    weight_three &= __builtin_popcountll(mask) == 3;
    columns.insert(mask);
    const int outputs = __builtin_popcount(uvl::tester_outputs(mask));
    tester_fanout &= outputs == 3;
    uvl::Bits512 response{};
    uvl::set_bit(response, chain, true);
    single_chain &= uvl::compact(response) == mask;
  }
  check(weight_three, "every compactor column has weight 3");
  check(columns.size() == uvl::kNumChains, "compactor columns distinct");
  check(tester_fanout, "every chain reaches exactly three tester outputs");
  check(single_chain, "one chain compacts to its own column");

  // Two chains that share a MISR input cancel there
  int first = -1, second = -1;
  for (int a = 0; a < uvl::kNumChains && second < 0; a++)
    for (int b = a + 1; b < uvl::kNumChains && second < 0; b++)
      if (__builtin_popcountll(column_mask(a) & column_mask(b)) == 1) first = a, second = b;
  uvl::Bits512 pair{};
  uvl::set_bit(pair, first, true);
  uvl::set_bit(pair, second, true);
  check(second >= 0 && uvl::compact(pair) == (column_mask(first) ^ column_mask(second)) &&
            __builtin_popcountll(uvl::compact(pair)) == 4,
        "two chains with one shared MISR input compacted");
  check(uvl::tester_outputs(0x0000000000000101ull) == 0 && uvl::tester_outputs(0x3ull) == 0x3,
        "tester outputs fold rows modulo 8");

  // Word-wide phase shifter and compactor against the per-chain definitions
  uint64_t random = 0x243F6A8885A308D3ull;
  bool shifter_words = true;
  bool compactor_words = true;
  for (int trial = 0; trial < 200; trial++) {
    random = uvl::ring_step(random) * 0x9E3779B97F4A7C15ull + 1;
    const uvl::Bits512 chains = uvl::phase_shift(random);
    uvl::Bits512 response{};
    uint64_t expected = 0;
    for (int chain = 0; chain < uvl::kNumChains; chain++) {
      const auto taps = uvl::phase_shifter_taps(chain);
      const bool bit = ((random >> taps[0]) ^ (random >> taps[1]) ^ (random >> taps[2])) & 1u;
      shifter_words &= uvl::bit_of(chains, chain) == bit;
      const bool hit = ((random * (chain + 1)) >> 29) & 1u;
      uvl::set_bit(response, chain, hit);
      if (hit) expected ^= column_mask(chain);
    }
    compactor_words &= uvl::compact(response) == expected;
  }
  check(shifter_words, "word-wide phase shifter equals the per-chain taps");
  check(compactor_words, "word-wide compactor equals the per-chain columns");
}

// Table separation

// Counts chain pairs and distances below steps where one chain's output repeats
// another's. Sixty-four consecutive states of a primitive ring span every
// state, so equal 64-bit runs of output mean equal sequences. With inject, the
// ring takes random channel bits at every step, and only repeats that no
// stream can break stay equal.
size_t brute_repeats(int steps, bool inject) {
  std::mt19937_64 rng(91);
  uint64_t ring = rng() | 1;
  std::vector<uvl::Bits512> outputs;
  for (int step = 0; step < steps + 64; step++) {
    outputs.push_back(uvl::phase_shift(ring));
    ring = uvl::ring_step(ring) ^ (inject ? uvl::injection_bits(static_cast<uint8_t>(rng())) : 0);
  }
  auto run_of = [&outputs](int chain, int start) {
    uint64_t run = 0;
    for (int k = 0; k < 64; k++) run |= uint64_t{uvl::bit_of(outputs[static_cast<size_t>(start + k)], chain)} << k;
    return run;
  };
  std::multiset<uint64_t> first_runs;
  for (int chain = 0; chain < uvl::kNumChains; chain++) first_runs.insert(run_of(chain, 0));
  size_t count = 0;
  for (int chain = 0; chain < uvl::kNumChains; chain++)
    for (int distance = 1; distance < steps; distance++) count += first_runs.count(run_of(chain, distance));
  return count;
}

// Counts chain pairs and distances below shifts whose single errors leave the
// MISR unchanged, by folding both errors through the compactor
size_t brute_cancellations(int shifts) {
  std::map<uint64_t, int> chain_of_column;
  for (int chain = 0; chain < uvl::kNumChains; chain++) {
    uvl::Bits512 response{};
    uvl::set_bit(response, chain, true);
    chain_of_column[uvl::compact(response)] = chain;
  }
  size_t count = 0;
  for (int chain = 0; chain < uvl::kNumChains; chain++) {
    uvl::Bits512 response{};
    uvl::set_bit(response, chain, true);
    uint64_t misr = uvl::misr_step(0, uvl::compact(response));
    for (int distance = 1; distance < shifts; distance++) {
      misr = uvl::misr_step(misr, 0);
      count += chain_of_column.count(misr);
    }
  }
  return count;
}

void check_separation() {
  const auto repeats = uvl::phase_shifter_repeats(2000, false);
  const auto stream_free = uvl::phase_shifter_repeats(uvl::kMaxShiftLen, true);
  const auto cancellations = uvl::compactor_cancellations(uvl::kMaxShiftLen);
  check(repeats.size() == brute_repeats(2000, false), "phase shifter repeats against a walk of the outputs");
  check(stream_free.size() == brute_repeats(uvl::kMaxShiftLen, true),
        "stream-free repeats against a walk with random injection");
  check(cancellations.size() == brute_cancellations(uvl::kMaxShiftLen),
        "compactor cancellations against single errors through the MISR");
  check(repeats.empty(), "no chain repeats another within 2000 ring steps (" + std::to_string(repeats.size()) + ")");
  check(stream_free.empty(), "no chain repeats another whatever the channel streams (" +
                                 std::to_string(stream_free.size()) + ")");
  check(cancellations.empty(), "no two single-chain errors cancel within one unload (" +
                                   std::to_string(cancellations.size()) + ")");
}

// Ring generator and MISR steps

void check_steps() {
  check(uvl::ring_step(1) == 2, "ring step without feedback");
  check(uvl::ring_step(0x8000000000000000ull) == 0xB000000000000001ull, "ring step with feedback");
  check(uvl::ring_step(0xC000000000000000ull) == 0x3000000000000001ull, "ring step with bit 62 and feedback");
  check(uvl::misr_step(0x8000000000000000ull, 0) == 0x1Bull, "MISR step with feedback");
  check(uvl::misr_step(0x1ull, 0x10ull) == 0x12ull, "MISR step with input");
  check(uvl::misr_step(0, 0xFFull) == 0xFFull, "MISR step from zero");

  uint64_t ring = 1;
  for (int n = 0; n < 64; n++) ring = uvl::ring_step(ring);
  check(ring == 0xB000000000000001ull, "x^64 mod p(x) after 64 ring steps from 1");
}

// SECDED

void check_secded() {
  check(uvl::secded_data_position(0) == 3 && uvl::secded_data_position(1) == 5 && uvl::secded_data_position(3) == 7 &&
            uvl::secded_data_position(4) == 9 && uvl::secded_data_position(57) == 65 &&
            uvl::secded_data_position(63) == 71,
        "SECDED data positions");
  check(uvl::secded_encode(0) == 0x00, "SECDED check bits of 0");
  check(uvl::secded_encode(0x1) == 0x83, "SECDED check bits of data bit 0 (position 3)");
  check(uvl::secded_encode(0x2) == 0x85, "SECDED check bits of data bit 1 (position 5)");
  check(uvl::secded_encode(0x8) == 0x07, "SECDED check bits of data bit 3 (position 7)");
  check(uvl::secded_encode(0x3) == 0x06, "SECDED check bits of data bits 0 and 1");
  check(uvl::secded_encode(1ull << 57) == 0xC1, "SECDED check bits of data bit 57 (position 65)");
  check(uvl::secded_encode(1ull << 63) == 0xC7, "SECDED check bits of data bit 63 (position 71)");

  const uint64_t words[] = {0, ~0ull, 0x55564C4201100000ull, 0x0123456789ABCDEFull, 0x8000000000000001ull,
                            0xB000000000000001ull};
  for (uint64_t data : words) {
    const uint8_t check_bits = uvl::secded_encode(data);
    const uvl::DecodeResult clean = uvl::secded_decode(data, check_bits);
    check(clean.data == data && !clean.corrected && !clean.uncorrectable, "SECDED clean word " + hex(data));

    bool singles = true;
    for (int bit = 0; bit < 72; bit++) {
      uint64_t bad_data = data;
      uint8_t bad_check = check_bits;
      if (bit < 64)
        bad_data ^= uint64_t{1} << bit;
      else
        bad_check ^= static_cast<uint8_t>(1u << (bit - 64));
      const uvl::DecodeResult result = uvl::secded_decode(bad_data, bad_check);
      singles &= result.corrected && !result.uncorrectable && result.data == data;
    }
    check(singles, "SECDED corrects every single-bit error of " + hex(data));

    bool doubles = true;
    for (int first = 0; first < 72; first++) {
      for (int second = first + 1; second < 72; second++) {
        uint64_t bad_data = data;
        uint8_t bad_check = check_bits;
        for (int bit : {first, second}) {
          if (bit < 64)
            bad_data ^= uint64_t{1} << bit;
          else
            bad_check ^= static_cast<uint8_t>(1u << (bit - 64));
        }
        const uvl::DecodeResult result = uvl::secded_decode(bad_data, bad_check);
        doubles &= result.uncorrectable && !result.corrected;
      }
    }
    check(doubles, "SECDED detects every double-bit error of " + hex(data));
  }

  // Seven flipped check bits give an odd error with syndrome 127, above every position
  const uint64_t data = 0x0123456789ABCDEFull;
  const uint8_t above = static_cast<uint8_t>(uvl::secded_encode(data) ^ 0x7F);
  const uvl::DecodeResult high = uvl::secded_decode(data, above);
  check(high.uncorrectable && !high.corrected, "SECDED odd error with syndrome 127 is uncorrectable");
}

// Capture window

void check_capture() {
  uvl::CaptureCfg worst_k2;
  worst_k2.pulses_a = 1;
  worst_k2.pulses_b = 4;
  worst_k2.stagger = 6;
  check(uvl::capture_distance(worst_k2, 0, 2) == 20, "capture distance of the K=2 worst case");
  const auto schedule_k2 = uvl::capture_schedule(worst_k2, 2);
  bool k2_edges = schedule_k2.size() == 5 && schedule_k2[0].offset == 3 && schedule_k2[0].pulse_a &&
                  !schedule_k2[0].pulse_b;
  for (int n = 0; n < 4 && k2_edges; n++) {
    k2_edges &= schedule_k2[n + 1].offset == 10 + 2 * n && schedule_k2[n + 1].pulse_b && !schedule_k2[n + 1].pulse_a;
  }
  check(k2_edges, "K=2 worst case pulses A at 3, B at 10, 12, 14 and 16");

  uvl::CaptureCfg worst_k3;
  worst_k3.pulses_a = 4;
  worst_k3.pulses_b = 4;
  worst_k3.stagger = 6;
  check(uvl::capture_distance(worst_k3, 0, 3) == 20, "capture distance of the K=3 worst case");
  const auto schedule_k3 = uvl::capture_schedule(worst_k3, 3);
  std::set<int> a_edges, b_edges;
  for (const auto& pulse : schedule_k3) {
    if (pulse.pulse_a) a_edges.insert(pulse.offset);
    if (pulse.pulse_b) b_edges.insert(pulse.offset);
  }
  check(a_edges == std::set<int>{4, 5, 6, 7} && b_edges == std::set<int>{10, 12, 14, 16},
        "K=3 worst case pulses A at 4 to 7, B at 10 to 16");

  uvl::CaptureCfg single;
  check(uvl::capture_distance(single, 0, 2) == 8 && uvl::capture_overhead(single, 0, 2) == 4,
        "one pulse each, K=2: A at 3, B at 4, d = 8");

  uvl::CaptureCfg b_first;
  b_first.b_first = true;
  b_first.pulses_a = 2;
  b_first.stagger = 3;
  const auto schedule_b = uvl::capture_schedule(b_first, 2);
  check(schedule_b.size() == 3 && schedule_b[0].offset == 4 && schedule_b[0].pulse_b && schedule_b[1].offset == 7 &&
            schedule_b[2].offset == 8 && uvl::capture_distance(b_first, 0, 2) == 12 &&
            uvl::capture_distance(b_first, 1, 2) == 12,
        "B first, stagger 3, K=2: B at 4, A at 7 and 8, d = 12");

  uvl::CaptureCfg manufacturing;
  manufacturing.pulses_a = 2;
  check(uvl::capture_distance(manufacturing, 0, 2) == 8 && uvl::capture_distance(manufacturing, 1, 2) == 8 &&
            uvl::capture_distance(worst_k2, 1, 3) == 20 && uvl::capture_distance(single, 1, 3) == 8,
        "manufacturing mode rounds d to a multiple of 4");

  for (int k = 2; k <= 3; k++) {
    int worst = 0;
    int worst_overhead = 0;
    bool legal_edges = true;
    for (int mode = 0; mode <= 1; mode++) {
      for (int pulses_a = 1; pulses_a <= 4; pulses_a++) {
        for (int pulses_b = 1; pulses_b <= 4; pulses_b++) {
          for (int order = 0; order <= 1; order++) {
            for (int stagger = 0; stagger <= 6; stagger++) {
              uvl::CaptureCfg cap;
              cap.pulses_a = pulses_a;
              cap.pulses_b = pulses_b;
              cap.b_first = order != 0;
              cap.stagger = stagger;
              const int distance = uvl::capture_distance(cap, mode, k);
              worst = std::max(worst, distance);
              worst_overhead = std::max(worst_overhead, uvl::capture_overhead(cap, mode, k));
              int count_a = 0, count_b = 0;
              for (const auto& pulse : uvl::capture_schedule(cap, k)) {
                legal_edges &= pulse.offset >= k + 1 && pulse.offset <= distance - k - 1;
                if (pulse.pulse_b) legal_edges &= pulse.offset % 2 == 0;
                count_a += pulse.pulse_a;
                count_b += pulse.pulse_b;
              }
              legal_edges &= count_a == pulses_a && count_b == pulses_b && distance % (mode == 0 ? 2 : 4) == 0;
            }
          }
        }
      }
    }
    check(worst == 20, "largest capture distance over every legal setting is 20, K=" + std::to_string(k));
    check(worst_overhead == 16, "largest pattern overhead is 16 cycles, K=" + std::to_string(k));
    check(legal_edges, "B pulses on B edges and pulse counts right over every legal setting, K=" + std::to_string(k));
  }
}

// OTP image

void check_image() {
  uvl::IntervalRecord record;
  record.index = 5;
  record.cap.pulses_a = 2;
  record.cap.pulses_b = 4;
  record.cap.b_first = true;
  record.cap.stagger = 6;
  record.seed = 0x0123456789ABCDEFull;
  record.signature = 0xFEDCBA9876543210ull;
  record.mask[0] = 0x1;
  record.mask[7] = 0x8000000000000000ull;
  record.diag_addr = 0x0400;

  check(uvl::record_word0(record) == 0x040000000000DD05ull, "record word 0 fields");
  check(uvl::header_word(16) == 0x55564C4201100000ull, "header word with 16 records");

  std::vector<uvl::IntervalRecord> records(6, uvl::IntervalRecord{});
  for (int i = 0; i < 6; i++) records[i].index = i;
  records[5] = record;
  const uvl::OtpImage image = uvl::build_image(records, 6);
  check(image.word(0) == uvl::header_word(6), "image header");
  check(image.word(0x0010 + 16 * 5 + 1) == record.seed && image.word(0x0010 + 16 * 5 + 2) == record.signature &&
            image.word(0x0010 + 16 * 5 + 3) == 0x1 && image.word(0x0010 + 16 * 5 + 10) == 0x8000000000000000ull,
        "image record 5 at 0x0060");
  check(image.word(0x0010 + 16 * 5 + 12) == 0 && image.data.count(0x0010 + 16 * 5 + 12) == 0 &&
            image.data.count(0x0010 + 16 * 5 + 15) == 0,
        "record gap words left blank");
  check(image.data.count(0x0010 + 16 * 5 + 11) == 1 && image.word(0x0010 + 16 * 5 + 11) == 0,
        "record word 11 written when the test-point word is 0");

  bool checks = true;
  for (const auto& entry : image.data) checks &= image.check_bits(entry.first) == uvl::secded_encode(entry.second);
  check(checks && image.data.size() == 1 + 6 * 12, "image check bits on every word");

  // Test-point word in word 11 [15:0], with its own check bits
  records[3].tp_word = 0xA5C3;
  const uvl::OtpImage tp_image = uvl::build_image(records, 6);
  check(tp_image.word(0x0010 + 16 * 3 + 11) == 0xA5C3 &&
            tp_image.check_bits(0x0010 + 16 * 3 + 11) == uvl::secded_encode(0xA5C3) &&
            tp_image.check.count(0x0010 + 16 * 3 + 11) == 1,
        "record word 11 holds the test-point word and its check bits");
  std::array<uint64_t, uvl::kRecordWords> tp_words{};
  for (int n = 0; n < uvl::kRecordWords; n++) tp_words[n] = tp_image.word(0x0010 + 16 * 3 + n);
  check(uvl::record_from_words(tp_words).tp_word == 0xA5C3, "test-point word decodes back");
  tp_words[uvl::kRecordWordTp] |= 0xFFFF0000ull;
  check(uvl::record_from_words(tp_words).tp_word == 0xA5C3, "word 11 bits above 15 are not part of the word");

  std::array<uint64_t, uvl::kRecordWords> words{};
  for (int n = 0; n < uvl::kRecordWords; n++) words[n] = image.word(0x0010 + 16 * 5 + n);
  const uvl::IntervalRecord back = uvl::record_from_words(words);
  check(back.index == 5 && back.cap.pulses_a == 2 && back.cap.pulses_b == 4 && back.cap.b_first &&
            back.cap.stagger == 6 && back.seed == record.seed && back.mask == record.mask && back.diag_addr == 0x0400,
        "record decodes back");
}

// Run structure

std::vector<uvl::IntervalRecord> make_records(int intervals) {
  std::vector<uvl::IntervalRecord> records(intervals);
  for (int i = 0; i < intervals; i++) {
    records[i].index = i;
    records[i].seed = 0x9E3779B97F4A7C15ull * static_cast<uint64_t>(i + 1);
    records[i].cap.pulses_a = 1 + i % 4;
    records[i].cap.pulses_b = 1 + (i + 1) % 4;
    records[i].cap.b_first = i % 2;
    records[i].cap.stagger = (2 * i) % 7;
  }
  return records;
}

void apply_capture(uvl::Partition& partition, const uvl::CaptureCfg& cap, int k) {
  for (const auto& pulse : uvl::capture_schedule(cap, k)) partition.capture_edge(pulse.pulse_a, pulse.pulse_b);
  partition.end_capture();
}

// A second, flat walk through the windows of a run without retries
std::vector<uint64_t> trace_signatures(const uvl::RunConfig& cfg, const std::vector<uvl::IntervalRecord>& records,
                                       const uvl::PartitionConfig& part) {
  const int intervals = cfg.interval_last + 1;
  const int patterns = cfg.pattern_last + 1;
  const int k = 1 + cfg.scan_en_part_stages;
  uvl::Partition partition(part);
  partition.reset();
  partition.set_x_seed(cfg.x_seed);

  std::vector<uint64_t> signatures(intervals, 0);
  uint64_t ring = 0;
  uint64_t misr = 0;
  for (int window = 0; window <= intervals * patterns; window++) {
    const bool loads = window < intervals * patterns;
    const bool unloads = window > 0;
    const int load_interval = window / patterns;
    const int unload_interval = (window - 1) / patterns;
    if (loads && window % patterns == 0) ring = records[load_interval].seed;
    if (unloads && (window - 1) % patterns == 0) misr = 0;

    for (int shift = 0; shift < cfg.shift_len; shift++) {
      if (unloads) {
        uvl::Bits512 response = partition.so();
        for (int n = 0; n < 8; n++) response[n] &= ~records[unload_interval].mask[n];
        misr = uvl::misr_step(misr, uvl::compact(response));
      }
      partition.shift(loads ? uvl::phase_shift(ring) : uvl::Bits512{});
      ring = uvl::ring_step(ring);
    }

    if (unloads && window % patterns == 0) signatures[unload_interval] = misr;
    if (loads) {
      partition.set_test_points(records[load_interval].tp_word, true);
      apply_capture(partition, records[load_interval].cap, k);
    }
  }
  return signatures;
}

void check_run_structure() {
  uvl::RunConfig cfg;
  cfg.interval_last = 2;
  cfg.pattern_last = 2;
  cfg.shift_len = 7;
  uvl::PartitionConfig part;
  part.length = 7;
  part.logic_seed = 11;
  auto records = make_records(3);
  records[1].mask[2] = 0xF0F0F0F0F0F0F0F0ull;
  records[2].mask[5] = ~0ull;

  const auto good = uvl::good_signatures(cfg, records, part);
  const auto trace = trace_signatures(cfg, records, part);
  check(good == trace, "signatures equal a flat window walk, 3 intervals of 3 patterns, L=7");
  check(good[0] != good[1] && good[1] != good[2] && good[0] != 0, "signatures differ between intervals");

  const uvl::RunPrediction clean = uvl::predict(cfg, records, part);
  check(clean.result == uvl::kResultPass && clean.cause == 0 && clean.class_lo == 0xEEE && clean.class_hi == 0 &&
            clean.retries_reg == 0 && clean.last_signature == good[2],
        "fault-free run passes with every interval class pass");
  check(clean.windows == 10 && clean.captures == 9, "I*P+1 windows and I*P captures");

  // Full-length chains take the same path
  uvl::RunConfig full = cfg;
  full.interval_last = 0;
  full.pattern_last = 1;
  full.shift_len = 200;
  uvl::PartitionConfig full_part;
  auto full_records = make_records(1);
  check(uvl::good_signatures(full, full_records, full_part) == trace_signatures(full, full_records, full_part),
        "signature equals a flat window walk at L=200");

  // Load-side fields reach their own interval's signature only
  auto reseeded = records;
  reseeded[1].seed ^= 1;
  const auto changed = uvl::good_signatures(cfg, reseeded, part);
  check(changed[0] == good[0] && changed[1] != good[1] && changed[2] == good[2],
        "seed of interval 1 changes interval 1 only");

  auto recaptured = records;
  recaptured[2].cap.stagger = 0;
  recaptured[2].cap.pulses_a = 3;
  const auto changed_capture = uvl::good_signatures(cfg, recaptured, part);
  check(changed_capture[0] == good[0] && changed_capture[1] == good[1] && changed_capture[2] != good[2],
        "capture configuration of interval 2 changes interval 2 only");

  // The mask of interval 1 covers the boundary window of interval 2
  auto remasked = records;
  remasked[2].mask[5] = 0;
  const auto unmasked = uvl::good_signatures(cfg, remasked, part);
  check(unmasked[0] == good[0] && unmasked[1] == good[1] && unmasked[2] != good[2],
        "mask of interval 2 reaches only interval 2's unloads");
}

// Retry, stop on fail and classification

uvl::PartitionConfig faulty_partition(int first_capture, int last_capture) {
  uvl::PartitionConfig part;
  part.length = 6;
  part.logic_seed = 5;
  for (int chain = 0; chain < uvl::kNumChains; chain += 37) {
    part.faults.push_back({chain % 2 ? uvl::Fault::STUCK1 : uvl::Fault::STUCK0, chain, chain % 6, first_capture,
                           last_capture});
  }
  return part;
}

void check_retry() {
  uvl::RunConfig cfg;
  cfg.interval_last = 2;
  cfg.pattern_last = 1;
  cfg.shift_len = 6;
  auto records = make_records(3);
  uvl::good_signatures(cfg, records, faulty_partition(0, -1));

  // Permanent fault in every capture
  const uvl::PartitionConfig permanent = faulty_partition(0, 1000000);
  const uvl::RunPrediction hard = uvl::predict(cfg, records, permanent);
  check(hard.result == uvl::kResultFail && hard.cause == uvl::kCauseMismatch && hard.class_lo == 0x111,
        "permanent fault fails every interval");

  cfg.retry_limit = 2;
  const uvl::RunPrediction hard_retry = uvl::predict(cfg, records, permanent);
  check(hard_retry.result == uvl::kResultFail && hard_retry.retries_reg == 0x2A &&
            hard_retry.attempt_signatures[0].size() == 3 &&
            hard_retry.attempt_signatures[0][0] == hard_retry.attempt_signatures[0][2],
        "permanent fault fails after two retries of each interval");

  // Intermittent fault in the captures of interval 0's first attempt (captures 0 and 1)
  cfg.retry_limit = 1;
  const uvl::RunPrediction soft = uvl::predict(cfg, records, faulty_partition(0, 1));
  check(soft.result == uvl::kResultIntermittent && soft.cause == uvl::kCauseMismatch && soft.class_lo == 0xEED &&
            soft.retries_reg == 0x1 && soft.signature[0] == records[0].signature &&
            soft.attempt_signatures[0][0] != records[0].signature,
        "mismatch that passes on retry is intermittent");
  // Windows 0, 1, 2 (boundary, captured), retry windows 0, 1, 2, then 3, 4, 5 and the flush
  check(soft.windows == 10 && soft.captures == 9, "retry reruns the unload-invalid window and the boundary window");

  uvl::RunConfig early = cfg;
  early.retry_after_boundary_capture = false;
  const uvl::RunPrediction soft_early = uvl::predict(early, records, faulty_partition(0, 1));
  check(soft_early.result == uvl::kResultIntermittent && soft_early.captures == 8,
        "retry before the boundary capture skips one capture");

  // Fault in interval 1's first attempt only (captures 2 and 3)
  const uvl::RunPrediction middle = uvl::predict(cfg, records, faulty_partition(2, 3));
  check(middle.result == uvl::kResultIntermittent && middle.class_lo == 0xEDE && middle.retries_reg == 0x4,
        "intermittent interval 1 alone");

  // No retries, fault in interval 0 only
  cfg.retry_limit = 0;
  const uvl::RunPrediction go_on = uvl::predict(cfg, records, faulty_partition(0, 1));
  check(go_on.result == uvl::kResultFail && go_on.class_lo == 0xEE1 && go_on.windows == 7,
        "failing interval 0 without stop on fail runs to the end");

  cfg.stop_on_fail = true;
  const uvl::RunPrediction stopped = uvl::predict(cfg, records, faulty_partition(0, 1));
  check(stopped.result == uvl::kResultFail && stopped.class_lo == 0x001 && stopped.windows == 3 &&
            stopped.last_signature == stopped.signature[0],
        "stop on fail ends the run after interval 0");
}

// Test points

// Shifts in a full load so that flop (chain, index) holds value(chain, index)
template <typename Value>
void load_state(uvl::Partition& partition, int first_index, Value value) {
  const int length = partition.length();
  for (int index = length - 1; index >= first_index; index--) {
    uvl::Bits512 si{};
    for (int chain = 0; chain < uvl::kNumChains; chain++) uvl::set_bit(si, chain, value(chain, index - first_index));
    partition.shift(si);
  }
}

// D value of a flop from the partition's gate alone, worked out from the seed
bool gate_value(const uvl::Partition& partition, int chain, int index) {
  const uvl::FlopFanin fanin = uvl::partition_fanin(partition.config(), chain, index);
  bool inputs[3];
  for (int n = 0; n < 3; n++) inputs[n] = partition.flop(fanin.chain[n], fanin.flop[n]);
  return uvl::partition_gate(fanin.op, inputs[0], inputs[1], inputs[2]);
}

void check_test_point_gates() {
  // Net 0 is the AND of six flops, four of them forced by a control point of
  // group 3 that reads flop (50, 5). Net 1 reaches no flop and is observed in
  // (60, 4) by group 5.
  uvl::PartitionConfig part;
  part.length = 6;
  part.logic_seed = 3;
  const std::vector<uvl::ChainPosition> and_inputs = {{10, 0}, {20, 1}, {30, 2}, {300, 3}, {310, 4}, {320, 0}};
  part.nets.push_back({and_inputs, {40, 2}});
  part.nets.push_back({{{70, 1}, {71, 1}}, {-1, 0}});
  part.control_points.push_back({3, 0, 4, {50, 5}});
  part.observe_points.push_back({5, 1, {60, 4}});

  // Forced inputs 0, the others 1, so the net reads 1 exactly while the point acts
  auto state = [&](bool data) {
    return [&and_inputs, data](int chain, int index) {
      for (size_t n = 0; n < and_inputs.size(); n++) {
        if (and_inputs[n].chain == chain && and_inputs[n].flop == index) return n >= 4;
      }
      if (chain == 50 && index == 5) return data;
      if (chain == 70 || chain == 71) return index == 1;
      return ((chain * 7 + index * 3) % 5) < 2;
    };
  };

  struct Case {
    const char* name;
    uint32_t enables;
    bool mode;
    bool data;
    bool control_acts;
    bool observe_acts;
  };
  const Case cases[] = {
      {"no group enabled", 0, true, true, false, false},
      {"group 3 without tp_mode", 1u << 3, false, true, false, false},
      {"group 3 with tp_mode and data 1", 1u << 3, true, true, true, false},
      {"group 3 with tp_mode and data 0", 1u << 3, true, false, false, false},
      {"other groups only", 0xFFFFu & ~(1u << 3) & ~(1u << 5), true, true, false, false},
      {"group 5 without tp_mode", 1u << 5, false, true, false, false},
      {"group 5 with tp_mode", 1u << 5, true, true, false, true},
      {"groups 3 and 5 with tp_mode", (1u << 3) | (1u << 5), true, true, true, true},
  };
  for (const Case& c : cases) {
    uvl::Partition partition(part);
    load_state(partition, 0, state(c.data));
    const bool target = gate_value(partition, 40, 2);
    const bool observed = gate_value(partition, 60, 4);
    const bool other = gate_value(partition, 41, 2);
    partition.set_test_points(c.enables, c.mode);
    partition.capture_edge(true, true);
    check(partition.flop(40, 2) == (target ^ c.control_acts) && partition.flop(60, 4) == (observed ^ c.observe_acts) &&
              partition.flop(41, 2) == other && !partition.any_x(),
          std::string("test-point capture, ") + c.name);
  }

  // A domain that does not pulse captures nothing, test point or not
  {
    uvl::Partition partition(part);
    load_state(partition, 0, state(true));
    partition.set_test_points(1u << 3, true);
    partition.capture_edge(false, true);
    check(partition.flop(40, 2) == state(true)(40, 2), "net folds only into a flop whose domain pulses");
  }

  // Stuck-at 0 on the net's output hides the forced value, stuck-at 1 shows without a point
  for (const uvl::Fault::Kind kind : {uvl::Fault::STUCK0, uvl::Fault::STUCK1}) {
    uvl::PartitionConfig broken = part;
    broken.faults.push_back({kind, 0, 0, 0, 1 << 30, 0});
    uvl::Partition partition(broken);
    load_state(partition, 0, state(true));
    const bool target = gate_value(partition, 40, 2);
    partition.set_test_points(1u << 3, true);
    partition.capture_edge(true, true);
    check(partition.flop(40, 2) == (target ^ (kind == uvl::Fault::STUCK1)),
          std::string("net output stuck at ") + (kind == uvl::Fault::STUCK1 ? "1" : "0") + " under an acting point");
  }

  // An X in the data flop makes the forced net X, and only while the point is enabled
  for (const bool enabled : {false, true}) {
    uvl::PartitionConfig with_x = part;
    with_x.xs.push_back({50, 0, 0, 0});
    uvl::Partition partition(with_x);
    load_state(partition, 0, state(true));
    partition.capture_edge(true, true);
    partition.end_capture();
    load_state(partition, 1, state(true));
    check(partition.flop_x(50, 5), "X shifted into the data flop");
    partition.set_test_points(enabled ? 1u << 3 : 0, true);
    partition.capture_edge(true, true);
    check(partition.flop_x(40, 2) == enabled,
          std::string("X in the data flop reaches the target ") + (enabled ? "with" : "without") + " the group");
  }
}

// Chain positions of a net spread over the partition
std::vector<uvl::ChainPosition> spread_inputs(int count, int first_chain, int length) {
  std::vector<uvl::ChainPosition> inputs;
  for (int n = 0; n < count; n++) inputs.push_back({(first_chain + 41 * n) % uvl::kNumChains, (3 * n + 1) % length});
  return inputs;
}

// Net 0 is a 12-input AND into flop (200, L/2) with a control point of group 2
// forcing `forced` inputs while flop (7, 0) holds 1. Net 1 is an 8-input AND
// that reaches no flop, observed in (90, 1) by group 9.
uvl::PartitionConfig test_point_partition(int length, uint64_t seed, int forced) {
  uvl::PartitionConfig part;
  part.length = length;
  part.logic_seed = seed;
  part.nets.push_back({spread_inputs(12, 3, length), {200, length / 2}});
  part.nets.push_back({spread_inputs(8, 5, length), {-1, 0}});
  part.control_points.push_back({2, 0, forced, {7, 0}});
  part.observe_points.push_back({9, 1, {90, 1}});
  return part;
}

uvl::PartitionConfig without_points(uvl::PartitionConfig part) {
  part.control_points.clear();
  part.observe_points.clear();
  return part;
}

void check_test_point_runs() {
  uvl::RunConfig cfg;
  cfg.interval_last = 2;
  cfg.pattern_last = 3;
  cfg.shift_len = 9;

  // Signatures of the released model for this run, no test points anywhere
  const std::vector<uint64_t> released = {0x0a5579b83667f7adull, 0x55c7dc0e46186998ull, 0x64b6936d01f60e5eull};
  uvl::PartitionConfig plain;
  plain.length = 9;
  plain.logic_seed = 21;
  auto plain_records = make_records(3);
  check(uvl::good_signatures(cfg, plain_records, plain) == released,
        "signatures without test points equal the released model's");

  // Points declared and every word zero
  const uvl::PartitionConfig part = test_point_partition(9, 21, 12);
  auto zero_records = make_records(3);
  const auto zero = uvl::good_signatures(cfg, zero_records, part);
  auto bare_records = make_records(3);
  check(zero == uvl::good_signatures(cfg, bare_records, without_points(part)),
        "every word zero gives the signatures of the partition without points");

  // The word of interval 1 reaches interval 1's signature only
  auto records = make_records(3);
  records[1].tp_word = 1u << 2;
  const auto one = uvl::good_signatures(cfg, records, part);
  check(one[0] == zero[0] && one[1] != zero[1] && one[2] == zero[2], "test-point word of interval 1 changes interval 1 only");
  records[1].tp_word = 0xFFFFu & ~(1u << 2) & ~(1u << 9);
  check(uvl::good_signatures(cfg, records, part) == zero, "groups without points change nothing");
  records[1].tp_word = 1u << 9;
  check(uvl::good_signatures(cfg, records, part) == zero, "an observe point on a fault-free net that stays 0 changes nothing");

  // Against the flat walk, with a different word in each interval
  records[0].tp_word = 1u << 2;
  records[1].tp_word = 0;
  records[2].tp_word = (1u << 2) | (1u << 9);
  check(uvl::good_signatures(cfg, records, part) == trace_signatures(cfg, records, part),
        "signatures with per-interval words equal a flat window walk");

  // A stuck-at 0 behind a 12-input AND, 10 inputs forced: pass without the
  // word, fail in the interval that enables it
  uvl::RunConfig two = cfg;
  two.interval_last = 1;
  two.pattern_last = 7;
  const uvl::PartitionConfig resistant = test_point_partition(9, 21, 10);
  uvl::PartitionConfig stuck = resistant;
  stuck.faults.push_back({uvl::Fault::STUCK0, 0, 0, 0, 1 << 30, 0});
  auto resistant_records = make_records(2);
  uvl::good_signatures(two, resistant_records, resistant);
  const uvl::RunPrediction hidden = uvl::predict(two, resistant_records, stuck);
  check(hidden.result == uvl::kResultPass, "stuck-at 0 behind the AND passes with every word zero");
  resistant_records[1].tp_word = 1u << 2;
  uvl::good_signatures(two, resistant_records, resistant);
  const uvl::RunPrediction found = uvl::predict(two, resistant_records, stuck);
  check(found.result == uvl::kResultFail && found.class_lo == 0x1E && found.cause == uvl::kCauseMismatch,
        "stuck-at 0 behind the AND fails in the interval whose word enables the point");

  // Stuck-at 1 on the net that reaches no flop, seen through the observe point only
  uvl::PartitionConfig hidden_net = resistant;
  hidden_net.faults.push_back({uvl::Fault::STUCK1, 0, 0, 0, 1 << 30, 1});
  auto observe_records = make_records(2);
  uvl::good_signatures(two, observe_records, resistant);
  check(uvl::predict(two, observe_records, hidden_net).result == uvl::kResultPass,
        "fault on an unobserved net passes with the observe group off");
  observe_records[0].tp_word = 1u << 9;
  uvl::good_signatures(two, observe_records, resistant);
  const uvl::RunPrediction observed = uvl::predict(two, observe_records, hidden_net);
  check(observed.result == uvl::kResultFail && observed.class_lo == 0xE1,
        "fault on an unobserved net fails with the observe group on");

  // Retry of interval 1: the boundary capture of interval 2's pattern 0 uses
  // word 2, the retry word 1 again
  uvl::RunConfig retry = cfg;
  retry.pattern_last = 1;
  retry.shift_len = 6;
  retry.retry_limit = 1;
  auto retry_records = make_records(3);
  retry_records[0].tp_word = 0x0001;
  retry_records[1].tp_word = 0x0002;
  retry_records[2].tp_word = 0x0004;
  uvl::good_signatures(retry, retry_records, faulty_partition(2, -1));
  const uvl::RunPrediction retried = uvl::predict(retry, retry_records, faulty_partition(2, 3));
  check(retried.result == uvl::kResultIntermittent &&
            retried.capture_words == std::vector<uint16_t>{1, 1, 2, 2, 4, 2, 2, 4, 4},
        "capture words of a retry of interval 1");
  // The retry's unload-invalid window loads pattern 0 of interval 1, and the flush keeps word 2
  check(retried.window_words == std::vector<uint16_t>{1, 1, 2, 2, 4, 2, 2, 4, 4, 4},
        "window words of a retry of interval 1");
  check(uvl::groups_always_on(retry, retry_records) == 0, "image leaves every group off in some interval");
  retry_records[1].tp_word |= 0x0005;
  retry_records[2].tp_word |= 0x0001;
  check(uvl::groups_always_on(retry, retry_records) == 0x0001, "group 0 on in every interval");

  // A diagnostic re-run applies its interval's word, and the tables follow the words
  uvl::RunConfig diag = two;
  diag.diag_en = true;
  auto diag_records = make_records(2);
  diag_records[1].tp_word = 1u << 2;
  uvl::good_signatures(diag, diag_records, resistant);
  uvl::good_diag_table(diag, diag_records, resistant);
  uvl::place_tables(diag_records);
  auto zero_diag = make_records(2);
  check(uvl::good_diag_words(diag, diag_records, resistant) != uvl::good_diag_words(diag, zero_diag, resistant),
        "diagnostic words follow the test-point word");
  const uvl::RunPrediction rerun = uvl::predict(diag, diag_records, stuck);
  bool rerun_words = rerun.captures == static_cast<int>(rerun.capture_words.size()) && rerun.captures == 24;
  for (int n = 16; n < 24 && rerun_words; n++) rerun_words = rerun.capture_words[n] == (1u << 2);
  check(rerun.result == uvl::kResultFail && rerun.diag_run == 0x2 && rerun_words && !rerun.fifo.empty(),
        "diagnostic re-run of interval 1 applies word 1 to every capture");

  // Manufacturing mode: TP_ENABLE 0 predicts the released outputs, a group on changes them
  uvl::RunConfig mfg = cfg;
  mfg.mode = 1;
  std::vector<uint8_t> tester_si(2000);
  uint64_t random = 7;
  for (auto& bits : tester_si) {
    random = random * 6364136223846793005ull + 1442695040888963407ull;
    bits = static_cast<uint8_t>(random >> 56);
  }
  auto fold = [](const std::vector<uint8_t>& outputs) {
    uint64_t value = 0;
    for (uint8_t bits : outputs) value = (value ^ bits) * 0x100000001B3ull;
    return value;
  };
  const auto mfg_plain = uvl::predict_manufacturing(mfg, uvl::MfgConfig{}, plain, tester_si);
  check(fold(mfg_plain.tester_so) == 0xa7a68a08745c3ee0ull && mfg_plain.tester_so.size() == 147,
        "tester outputs without test points equal the released model's");
  const auto mfg_zero = uvl::predict_manufacturing(mfg, uvl::MfgConfig{}, part, tester_si);
  const auto mfg_bare = uvl::predict_manufacturing(mfg, uvl::MfgConfig{}, without_points(part), tester_si);
  check(mfg_zero.tester_so == mfg_bare.tester_so, "TP_ENABLE 0 gives the outputs of the partition without points");
  mfg.tp_enable = 1u << 2;
  const auto mfg_on = uvl::predict_manufacturing(mfg, uvl::MfgConfig{}, part, tester_si);
  check(mfg_on.tester_so != mfg_zero.tester_so, "TP_ENABLE with a control group changes the tester outputs");
}

// X tracking

// Commits that the sequencer leaves out, and what LOG_CLEAR leaves
void check_missed_commit_and_log_clear() {
  uvl::RunConfig cfg;
  cfg.interval_last = 2;
  cfg.pattern_last = 1;
  cfg.shift_len = 6;
  auto records = make_records(3);
  records[0].tp_word = 0x0011;
  records[1].tp_word = 0x0011;
  records[2].tp_word = 0x0300;
  uvl::PartitionConfig part;
  part.length = 6;
  part.logic_seed = 5;
  uvl::good_signatures(cfg, records, part);
  const uvl::RunPrediction run = uvl::predict(cfg, records, part);
  check(run.window_words == std::vector<uint16_t>{0x11, 0x11, 0x11, 0x11, 0x300, 0x300, 0x300},
        "window words with intervals 0 and 1 sharing a word");
  check(uvl::missed_commit_cause(run, 0) == uvl::kCauseTestPoint, "missed first commit of a nonzero word");
  check(uvl::missed_commit_cause(run, 2) == 0, "missed commit of the word already on tp_en");
  check(uvl::missed_commit_cause(run, 4) == uvl::kCauseTestPoint, "missed commit of a new word");
  check(uvl::missed_commit_cause(run, 7) == 0, "no window 7");

  uvl::LogImage failed_run;
  failed_run.result = uvl::kResultFail;
  failed_run.cause = uvl::kCauseMismatch;
  failed_run.error = true;
  failed_run.diag_run = 0x1;
  failed_run.fifo_count = 3;
  failed_run.fifo_dropped = 2;
  const uvl::LogImage clear = uvl::log_clear(failed_run, 0, false);
  check(clear.result == uvl::kResultNone && clear.cause == 0 && !clear.error && clear.diag_run == 0 &&
            clear.fifo_count == 0 && clear.fifo_dropped == 0,
        "LOG_CLEAR after a failed run clears the whole log");
  const uvl::LogImage held = uvl::log_clear(failed_run, uvl::kCauseRunStatus, false);
  check(held.result == uvl::kResultBistFault && held.cause == uvl::kCauseRunStatus && held.error,
        "LOG_CLEAR logs a held cause again");
  uvl::LogImage stuck_idle;
  stuck_idle.result = uvl::kResultBistFault;
  stuck_idle.cause = uvl::kCauseCountMismatch;
  stuck_idle.error = true;
  stuck_idle.diag_clean = 0x2;
  const uvl::LogImage kept = uvl::log_clear(stuck_idle, 0, true);
  check(kept.result == uvl::kResultBistFault && kept.cause == uvl::kCauseCountMismatch && kept.error &&
            kept.diag_clean == 0,
        "LOG_CLEAR before the safe-state decision clears only the diagnostic part");
}

// Result codes and the register file's run lock

void check_result_codes() {
  const int codes[] = {uvl::kResultNone,    uvl::kResultFail,     uvl::kResultBistFault,    uvl::kResultAborted,
                       uvl::kResultRunning, uvl::kResultComplete, uvl::kResultIntermittent, uvl::kResultPass};
  const int ended_well[] = {uvl::kResultPass, uvl::kResultIntermittent, uvl::kResultComplete};
  bool apart = true;
  for (int good : ended_well) {
    for (int other : codes) {
      if (other != good && __builtin_popcount(static_cast<unsigned>(good ^ other)) < 2) apart = false;
    }
  }
  check(apart, "pass, intermittent and complete are two bits from every other code");
  int listed = 0;
  for (uint32_t code = 0; code < 16; code++) listed += uvl::is_result_code(code);
  check(listed == 8, "eight of the sixteen RESULT values are codes");

  const uint32_t result = uvl::kResultError | uvl::kResultBistFault;
  check(uvl::result_code(result) == uvl::kResultBistFault && uvl::result_error(result) &&
            !uvl::result_error(uvl::kResultPass),
        "RESULT[3:0] is the code and RESULT[4] the error");
  const std::vector<int> classes = {uvl::kResultPass, uvl::kResultFail, uvl::kResultIntermittent,
                                    uvl::kResultBistFault, uvl::kResultNone, uvl::kResultNone,
                                    uvl::kResultNone, uvl::kResultPass, uvl::kResultFail};
  const uint32_t low = uvl::class_register(classes, 0), high = uvl::class_register(classes, 8);
  check(low == 0xE0002D1Eu && high == 0x1u, "CLASS_LO and CLASS_HI hold a nibble per interval");
  bool fields = true;
  for (size_t n = 0; n < classes.size(); n++)
    fields = fields && uvl::class_code(n < 8 ? low : high, static_cast<int>(n)) == static_cast<uint32_t>(classes[n]);
  check(fields, "class_code reads each interval's nibble");
  check(uvl::kVersionValue == 0x00010005u && uvl::kCauseRunRecord == 1u << 21, "VERSION 1.5 and cause 21");
}

void check_run_lock() {
  using uvl::RegisterModel;
  using uvl::RunPhase;
  RegisterModel regs;
  check(regs.status_flags() == 0 && regs.config(uvl::kRegRun) == 0x00C8FF0Fu, "register file at rst_n");

  // APB takes ownership with a write, the TAP is then refused
  check(regs.write(uvl::kSideApb, uvl::kRegRun, 0x00100301u) && regs.owner() == uvl::kSideApb,
        "first configuration write takes ownership");
  check(!regs.write(uvl::kSideTap, uvl::kRegMode, 0x2), "the other side's write is refused");
  check(!regs.write(uvl::kSideApb, uvl::kRegRun, 0x00000301u) && regs.config(uvl::kRegRun) == 0x00100301u,
        "SHIFT_LEN 0 is refused and the register keeps its value");
  check(!regs.write(uvl::kSideApb, uvl::kRegWdogProgress, 63) && regs.write(uvl::kSideApb, uvl::kRegWdogProgress, 64),
        "WDOG_PROGRESS minimum");
  check(!regs.write(uvl::kSideApb, uvl::kRegTpEnable, 0x1234, false), "APB write without privilege is refused");
  check(regs.write(uvl::kSideApb, uvl::kRegTpEnable, 0x1234), "TP_ENABLE written");
  check(!regs.write(uvl::kSideApb, uvl::kRegCtrl, uvl::kCtrlStart | uvl::kCtrlAbort), "two command bits refused");
  check(regs.write(uvl::kSideApb, uvl::kRegCtrl, 0) && regs.write(uvl::kSideApb, uvl::kRegCtrl, 1u << 7),
        "CTRL with no command bit does nothing");

  // START, then the run and its end in the guard's view with the partition clamped
  check(regs.write(uvl::kSideApb, uvl::kRegCtrl, uvl::kCtrlStart) && regs.phase() == RunPhase::kRun &&
            regs.log().result == uvl::kResultRunning,
        "START accepted");
  const uint32_t configured = regs.config(uvl::kRegTpEnable);
  uvl::LogImage fault;
  fault.result = uvl::kResultBistFault;
  fault.cause = uvl::kCauseCountMismatch;
  fault.error = true;
  fault.fifo_count = 2;
  for (RunPhase phase : {RunPhase::kRun, RunPhase::kSelfCheck, RunPhase::kSafeState}) {
    regs.set_phase(phase);
    if (phase != RunPhase::kRun) regs.set_log(fault);
    const char* where = phase == RunPhase::kRun         ? " in the run"
                        : phase == RunPhase::kSelfCheck ? " while the self-check counts"
                                                        : " in the safe state";
    check(regs.run_lock() && (regs.status_flags() & uvl::kStatusRunActive),
          std::string("run lock and STATUS.RUN_ACTIVE") + where);
    bool refused = true;
    for (uvl::RequestSide side : {uvl::kSideApb, uvl::kSideTap}) {
      refused = refused && !regs.write(side, uvl::kRegTpEnable, 0x4321) && !regs.write(side, uvl::kRegMode, 0x2) &&
                !regs.write(side, uvl::kRegCtrl, uvl::kCtrlStart) && !regs.write(side, uvl::kRegCtrl, uvl::kCtrlRelease);
    }
    check(refused && regs.config(uvl::kRegTpEnable) == configured && regs.config(uvl::kRegMode) == 0 &&
              regs.owner() == uvl::kSideApb,
          std::string("configuration writes, START and RELEASE refused") + where);
    check(regs.write(uvl::kSideApb, uvl::kRegCtrl, uvl::kCtrlAbort) &&
              !regs.write(uvl::kSideTap, uvl::kRegCtrl, uvl::kCtrlAbort),
          std::string("ABORT from APB, not from the TAP that does not own") + where);
    if (phase == RunPhase::kRun) {
      check(!regs.write(uvl::kSideApb, uvl::kRegCtrl, uvl::kCtrlLogClear), "LOG_CLEAR refused in the run");
    } else {
      check(regs.write(uvl::kSideApb, uvl::kRegCtrl, uvl::kCtrlLogClear) &&
                regs.log().result == uvl::kResultBistFault && regs.log().cause == uvl::kCauseCountMismatch &&
                regs.log().error && regs.log().fifo_count == 0,
            std::string("LOG_CLEAR clears only the diagnostic part") + where);
      check((regs.status_flags() & RegisterModel::kStatusFlagMask) ==
                (uvl::kSideApb | uvl::kStatusRunActive | uvl::kStatusError | uvl::kStatusStartBlocked),
            std::string("STATUS flags") + where);
    }
  }

  // The lock holds until rst_n, which returns every register to reset
  regs.reset();
  check(regs.status_flags() == 0 && regs.config(uvl::kRegTpEnable) == 0 &&
            regs.write(uvl::kSideTap, uvl::kRegTpEnable, 0x00FF) && regs.owner() == uvl::kSideTap,
        "rst_n ends the lock, and the TAP may take ownership");

  // After an ordinary run end the log clears in full and the block may be released
  regs.write(uvl::kSideTap, uvl::kRegCtrl, uvl::kCtrlStart);
  uvl::LogImage failed;
  failed.result = uvl::kResultFail;
  failed.cause = uvl::kCauseMismatch;
  failed.error = true;
  regs.set_log(failed);
  regs.set_phase(RunPhase::kNone);
  check(!regs.run_lock() && regs.write(uvl::kSideTap, uvl::kRegMode, 0x2) &&
            !regs.write(uvl::kSideTap, uvl::kRegCtrl, uvl::kCtrlStart),
        "after the run configuration is free and START waits for LOG_CLEAR");
  check(regs.write(uvl::kSideTap, uvl::kRegCtrl, uvl::kCtrlLogClear) && regs.log().result == uvl::kResultNone &&
            !regs.log().error && regs.write(uvl::kSideApb, uvl::kRegCtrl, uvl::kCtrlRelease) && regs.owner() == 0,
        "full LOG_CLEAR after the run, APB RELEASE");

  // A fail read as none through a stuck result bit still blocks START by its error
  uvl::LogImage lost;
  lost.cause = uvl::kCauseMismatch;
  lost.error = true;
  regs.set_log(lost);
  check((regs.status_flags() & uvl::kStatusStartBlocked) && !regs.write(uvl::kSideApb, uvl::kRegCtrl, uvl::kCtrlStart) &&
            regs.phase() == RunPhase::kNone && regs.owner() == 0,
        "RESULT none with the error set blocks START");
}

void check_x() {
  uvl::RunConfig cfg;
  cfg.interval_last = 1;
  cfg.pattern_last = 1;
  cfg.shift_len = 8;
  uvl::PartitionConfig part;
  part.length = 8;
  part.logic_seed = 3;
  auto records = make_records(2);

  // X in chain 70 at the last capture of interval 0 (capture 1), unloaded in the first window of interval 1
  part.xs.push_back({70, 5, 1, 1});
  const auto masks = uvl::x_masks(cfg, records, part);
  check(uvl::bit_of(masks[0], 70) && masks[1] == uvl::Bits512{}, "X of capture 1 lands in interval 0's unloads only");

  const uvl::RunPrediction open = uvl::predict(cfg, records, part);
  check(open.x_reached_misr && open.x_reached_per_interval[0] && !open.x_reached_per_interval[1],
        "unmasked X reaches the MISR");

  auto covered = records;
  covered[0].mask = masks[0];
  const uvl::RunPrediction masked = uvl::predict(cfg, covered, part);
  check(!masked.x_reached_misr, "X on a masked chain does not reach the MISR");

  uvl::RunConfig other_seed = cfg;
  other_seed.x_seed = 99;
  check(uvl::predict(other_seed, covered, part).signature == masked.signature,
        "masked X leaves the signatures independent of the X values");

  auto wrong = records;
  wrong[1].mask = masks[0];
  check(uvl::predict(cfg, wrong, part).x_reached_misr, "the next interval's mask does not cover the boundary unload");

  // X from the first capture of interval 1 (capture 2) needs interval 1's mask
  uvl::PartitionConfig late = part;
  late.xs = {{70, 5, 2, 2}};
  const auto late_masks = uvl::x_masks(cfg, records, late);
  check(late_masks[0] == uvl::Bits512{} && uvl::bit_of(late_masks[1], 70), "X of capture 2 lands in interval 1");
  auto late_covered = records;
  late_covered[1].mask = late_masks[1];
  check(!uvl::predict(cfg, late_covered, late).x_reached_misr, "interval 1's mask covers its own X");
}


// OTP scan

void check_scan() {
  uvl::RunConfig cfg;
  cfg.interval_last = 2;
  auto records = make_records(3);
  const uvl::OtpImage good = uvl::build_image(records, 3);
  const uvl::OtpScan clean = uvl::scan_image(good, cfg);
  check(clean.cause == 0 && clean.corrected_words == 0 && clean.bad_record == -1, "clean image scans clean");

  uvl::OtpImage single = good;
  single.data[0x0010 + 16 + 4] ^= 1ull << 17;
  const uvl::OtpScan corrected = uvl::scan_image(single, cfg);
  check(corrected.cause == 0 && corrected.corrected_words == 1,
        "single-bit error in record 1 is corrected and counted");

  uvl::OtpImage double_error = good;
  double_error.data[0x0010 + 16 + 4] ^= 0x3;
  const uvl::OtpScan uncorrectable = uvl::scan_image(double_error, cfg);
  check(uncorrectable.cause == uvl::kCauseOtpUncorrectable && uncorrectable.bad_record == 1,
        "double-bit error in record 1 is uncorrectable");

  uvl::OtpImage header_double = good;
  header_double.check[0] ^= 0x03;
  check(uvl::scan_image(header_double, cfg).cause == uvl::kCauseOtpUncorrectable, "double-bit error in the header");

  uvl::OtpImage magic = good;
  magic.put(0, uvl::header_word(3) ^ (1ull << 40));
  check(uvl::scan_image(magic, cfg).cause == uvl::kCauseBadHeader, "wrong magic is a bad header");

  uvl::OtpImage version = good;
  version.put(0, uvl::header_word(3, 0x03));
  check(uvl::scan_image(version, cfg).cause == uvl::kCauseBadHeader, "version 0x03 is a bad header");
  version.put(0, uvl::header_word(3, 0x00));
  check(uvl::scan_image(version, cfg).cause == uvl::kCauseBadHeader, "version 0x00 is a bad header");

  const uvl::OtpImage short_count = uvl::build_image(records, 2);
  check(uvl::scan_image(short_count, cfg).cause == uvl::kCauseBadHeader, "record count below the interval count");

  auto misnumbered = records;
  misnumbered[2].index = 3;
  const uvl::OtpScan index = uvl::scan_image(uvl::build_image(misnumbered, 3), cfg);
  check(index.cause == uvl::kCauseRecordIndex && index.bad_record == 2, "record 2 with INDEX 3");

  auto stagger = records;
  stagger[0].cap.stagger = 7;
  const uvl::OtpScan bad_field = uvl::scan_image(uvl::build_image(stagger, 3), cfg);
  check(bad_field.cause == uvl::kCauseBadRecordField && bad_field.bad_record == 0, "record 0 with STAGGER 7");
}

// Manufacturing mode

void check_manufacturing() {
  uvl::RunConfig cfg;
  cfg.mode = 1;
  cfg.shift_len = 1;
  cfg.mfg_capture.pulses_a = 2;
  uvl::PartitionConfig part;
  part.length = 1;
  part.logic_seed = 9;

  check(uvl::injection_bits(0x01) == 0x11 && uvl::injection_bits(0x80) == 0x1100000000000000ull,
        "channel c injects into ring bits 8c and 8c+4");

  std::vector<uint8_t> tester_si(64, 0);
  const auto quiet = uvl::predict_manufacturing(cfg, uvl::MfgConfig{}, part, tester_si);
  bool sync = true;
  for (int n = 0; n < 8; n++) sync &= quiet.slot_kind[n] == 'Y' && quiet.tester_so[n] == (n % 2 ? 0x5A : 0xA5);
  check(sync, "sync slots show 0xA5 and 0x5A");
  bool warm_up = true;
  for (int n = 8; n < 16; n++) warm_up &= quiet.slot_kind[n] == 'W' && quiet.tester_so[n] == 0;
  check(warm_up, "warm-up slots 8 to 15 show 0");
  // A, A at 3 and 4, B at 4, d = 8, so one capture slot after the window's last shift slot
  const std::string kinds(quiet.slot_kind.begin(), quiet.slot_kind.end());
  check(kinds == "YYYYYYYYWWWWWWWWSCSTT" && quiet.capture_slots == 1 && quiet.first_shift_slot == 16,
        "slot sequence of one pattern with L=1");
  bool zeros = true;
  for (size_t n = 8; n < quiet.tester_so.size(); n++) zeros &= quiet.tester_so[n] == 0;
  check(zeros, "zero channels keep the ring and every response at zero");

  // Channel bits in warm-up slots 8 and 11 and in the first shift slot
  tester_si[8] = 0x01;
  tester_si[11] = 0x80;
  tester_si[16] = 0x3C;
  const auto driven = uvl::predict_manufacturing(cfg, uvl::MfgConfig{}, part, tester_si);
  uint64_t ring = 0;
  for (int n = 8; n < 16; n++) ring = uvl::ring_step(ring) ^ uvl::injection_bits(tester_si[n]);
  uvl::Partition partition(part);
  partition.reset();
  partition.shift(uvl::phase_shift(ring));
  apply_capture(partition, cfg.mfg_capture, 2);
  const uint8_t expected = uvl::tester_outputs(uvl::compact(partition.so()));
  check(expected != 0 && driven.tester_so[20] == expected && driven.tester_so[18] == 0,
        "flush response on tester_so two slots later");

  // Sync and capture slots ignore tester_si
  auto noisy = tester_si;
  for (int n = 0; n < 8; n++) noisy[n] = static_cast<uint8_t>(0x11 * n + 0x5B);
  noisy[17] = 0xFF;
  const auto ignored = uvl::predict_manufacturing(cfg, uvl::MfgConfig{}, part, noisy);
  check(ignored.tester_so == driven.tester_so, "sync and capture slots ignore tester_si");
}

// Diagnostic words

void check_diag() {
  uvl::RunConfig cfg;
  cfg.interval_last = 1;
  cfg.pattern_last = 2;
  cfg.shift_len = 5;
  uvl::PartitionConfig part;
  part.length = 5;
  part.logic_seed = 21;
  auto records = make_records(2);
  records[1].mask[3] = 0xFFFF0000FFFF0000ull;
  uvl::good_signatures(cfg, records, part);
  const auto words = uvl::good_diag_words(cfg, records, part);

  // Pattern 0 unloads the same response in a run of one pattern
  uvl::RunConfig single = cfg;
  single.interval_last = 0;
  single.pattern_last = 0;
  auto first = records;
  first.resize(1);
  const uint64_t signature = uvl::good_signatures(single, first, part)[0];
  check(words.size() == 6 && static_cast<uint32_t>(words[0]) ==
                                 (static_cast<uint32_t>(signature) ^ static_cast<uint32_t>(signature >> 32)),
        "diagnostic word folds the signature of the pattern alone");

  // Groups 13 and 15 (chains 208 to 223 and 240 to 255) are masked in interval 1
  bool masked_groups = true;
  for (int pattern = 3; pattern < 6; pattern++) {
    masked_groups &= ((words[pattern] >> (32 + 13)) & 1u) == 0 && ((words[pattern] >> (32 + 15)) & 1u) == 0;
  }
  check(masked_groups, "masked 16-chain groups have even parity");

  const uvl::RunPrediction clean = uvl::predict(cfg, records, part);
  check(clean.diag_words == words, "diagnostic words of a clean run");
}

// Low-toggle selector

// S_p as x^p * S_0 modulo x^8 + x^4 + x^3 + x^2 + 1, by carry-less products
uint8_t selector_by_product(int interval, int pattern) {
  unsigned value = 0x80u | static_cast<unsigned>(interval);
  for (int p = 0; p < pattern; p++) {
    value <<= 1;
    if (value & 0x100u) value ^= 0x11Du;
  }
  return static_cast<uint8_t>(value);
}

void check_low_toggle_selector() {
  check(uvl::toggle_selector(3, 0) == 0x83 && uvl::toggle_selector(3, 1) == 0x1B && uvl::toggle_selector(3, 2) == 0x36,
        "selector example of interval 3");
  check(uvl::held_groups(3, 0, 2) == 0x18 && uvl::held_groups(3, 1, 2) == 0x18 && uvl::held_groups(3, 2, 2) == 0xC0,
        "held groups of the example");
  check(uvl::held_groups(0, 0, 0) == 0 && uvl::held_groups(5, 7, 7) != 0xFF, "no group held at n = 0, seven at most");

  bool same = true;
  for (int interval = 0; interval < 16; interval++) {
    for (int pattern = 0; pattern < 300; pattern++)
      same &= uvl::toggle_selector(interval, pattern) == selector_by_product(interval, pattern);
  }
  check(same, "selector sequence against the polynomial product");

  // Period 255 from every start
  bool period = true;
  for (int interval = 0; interval < 16; interval++) {
    const uint8_t start = uvl::toggle_selector(interval, 0);
    for (int p = 1; p < 255; p++) period &= uvl::toggle_selector(interval, p) != start;
    period &= uvl::toggle_selector(interval, 255) == start;
  }
  check(period, "selector period 255");

  bool wrap = true;
  for (int first = 0; first < 8; first++) {
    for (int n = 0; n <= 7; n++) {
      int count = 0;
      uint8_t groups = 0;
      for (int k = 0; k < n; k++) groups |= static_cast<uint8_t>(1u << ((first + k) & 7));
      count = __builtin_popcount(groups);
      wrap &= count == n;
    }
  }
  check(wrap, "held groups wrap modulo 8");
}

// A flat BIST run for cross-checks: every pattern loaded whole, captured and
// read out of the partition flop by flop, one compare per interval
struct FlatRun {
  std::vector<uint64_t> signatures;
  std::vector<uint64_t> words;
};

FlatRun flat_run(const uvl::RunConfig& cfg, const std::vector<uvl::IntervalRecord>& records,
                 const uvl::PartitionConfig& part) {
  const int intervals = cfg.interval_last + 1;
  const int patterns = cfg.pattern_last + 1;
  const int length = cfg.shift_len;
  uvl::Partition partition(part);
  partition.reset();
  partition.set_x_seed(cfg.x_seed);
  FlatRun run;

  for (int interval = 0; interval < intervals; interval++) {
    const uvl::IntervalRecord& record = records[interval];
    uint64_t ring = record.seed;
    uint64_t misr = 0;
    for (int pattern = 0; pattern < patterns; pattern++) {
      // Held groups from the selector formula
      const uint8_t selector = selector_by_product(interval, pattern);
      bool held[8] = {};
      for (int k = 0; k < record.low_toggle; k++) held[((selector & 7) + k) % 8] = true;

      std::vector<uvl::Bits512> loads(static_cast<size_t>(length));
      for (int shift = 0; shift < length; shift++) {
        for (int chain = 0; chain < uvl::kNumChains; chain++) {
          const bool bit = table_bit(ring, chain);
          const bool value = held[chain / 64] && shift > 0 ? uvl::bit_of(loads[0], chain) : bit;
          uvl::set_bit(loads[static_cast<size_t>(shift)], chain, value);
        }
        ring = (ring << 1) ^ ((ring >> 63) ? 0xB000000000000001ull : 0);
      }
      for (const auto& load : loads) partition.shift(load);
      apply_capture(partition, record.cap, 1 + cfg.scan_en_part_stages);

      // Mask: base, then this pattern's overrides
      uvl::Bits512 mask = record.mask;
      for (int e = 0; e < uvl::override_entries(record); e++) {
        if (record.overrides[e].pattern == pattern) mask[record.overrides[e].group] = record.overrides[e].mask;
      }

      uint64_t alone = 0;
      uint32_t parity = 0;
      for (int shift = 0; shift < length; shift++) {
        uint64_t c = 0;
        for (int chain = 0; chain < uvl::kNumChains; chain++) {
          if (!partition.flop(chain, length - 1 - shift) || uvl::bit_of(mask, chain)) continue;
          c ^= column_mask(chain);
          parity ^= 1u << (chain / 16);
        }
        misr = (misr << 1) ^ ((misr >> 63) ? 0x1Bull : 0) ^ c;
        alone = (alone << 1) ^ ((alone >> 63) ? 0x1Bull : 0) ^ c;
      }
      run.words.push_back((uint64_t{parity} << 32) | (static_cast<uint32_t>(alone) ^ static_cast<uint32_t>(alone >> 32)));
    }
    run.signatures.push_back(misr);
  }
  return run;
}

void check_low_toggle_and_overrides() {
  uvl::RunConfig cfg;
  cfg.interval_last = 2;
  cfg.pattern_last = 3;
  cfg.shift_len = 6;
  uvl::PartitionConfig part;
  part.length = 6;
  part.logic_seed = 33;
  auto records = make_records(3);
  records[0].low_toggle = 2;
  records[1].low_toggle = 7;
  records[2].low_toggle = 0;
  records[0].mask[1] = 0x00FF00FF00FF00FFull;

  // Overrides, one on each interval's last pattern
  records[0].overrides = {{1, 2, ~uint64_t{0}, 0}, {3, 0, 0x0F0F0F0F0F0F0F0Full, 0}, {3, 1, 0, 0}};
  records[1].overrides = {{0, 7, 0xFFFF, 0}, {3, 5, ~uint64_t{0}, 0}};
  uvl::place_tables(records);
  check(records[0].override_count == 3 && records[0].override_addr == uvl::kTableBase &&
            records[1].override_addr == uvl::kTableBase + 6 && records[2].override_addr == 0,
        "place_tables lays the tables out in order");

  const FlatRun flat = flat_run(cfg, records, part);
  uvl::good_signatures(cfg, records, part);
  const uvl::RunPrediction prediction = uvl::predict(cfg, records, part);
  check(prediction.diag_words == flat.words, "per-pattern words with overrides and low-toggle against a flat run");
  check(prediction.signature == flat.signatures && prediction.result == uvl::kResultPass,
        "signatures with overrides and low-toggle against a flat run");

  // Hand-worked override: group 2 fully masked for pattern 1 only
  bool group_two = true;
  for (int g = 8; g < 12; g++) group_two &= ((prediction.diag_words[1] >> (32 + g)) & 1u) == 0;
  check(group_two, "override masks group 2 of pattern 1");
  check(uvl::unload_mask(records[0], 3)[0] == 0x0F0F0F0F0F0F0F0Full && uvl::unload_mask(records[0], 3)[1] == 0 &&
            uvl::unload_mask(records[0], 2)[1] == records[0].mask[1],
        "overrides replace base words for one pattern only");

  // Low-toggle changes the loads but not the ring: interval 2 unchanged
  auto plain = records;
  plain[0].low_toggle = 0;
  plain[1].low_toggle = 0;
  uvl::good_signatures(cfg, plain, part);
  check(plain[2].signature == records[2].signature && plain[0].signature != records[0].signature,
        "low-toggle leaves later intervals as they were");

  // The override of interval 0's last pattern is unloaded in interval 1's first window
  auto without_last = records;
  without_last[0].overrides.pop_back();
  without_last[0].overrides.pop_back();
  uvl::place_tables(without_last);
  const auto words_without = uvl::predict(cfg, without_last, part).diag_words;
  check(words_without[3] != prediction.diag_words[3] && words_without[4] == prediction.diag_words[4],
        "last pattern's override stays with its own interval");

  // Image holds the tables
  const uvl::OtpImage image = uvl::build_image(records, 3);
  check(image.word(uvl::kTableBase) == (1u | (2u << 8)) && image.word(uvl::kTableBase + 1) == ~uint64_t{0} &&
            image.word(uvl::kTableBase + 7) == 0xFFFF,
        "override entries in the image");
  check(uvl::scan_image(image, cfg).cause == 0, "good override tables scan clean");
}

void check_broken_tables() {
  uvl::RunConfig cfg;
  cfg.interval_last = 1;
  cfg.pattern_last = 5;
  cfg.shift_len = 4;
  uvl::PartitionConfig part;
  part.length = 4;
  std::mt19937_64 rng(5);

  auto records = make_records(2);
  records[1].overrides = uvl::random_override_table(12, cfg.pattern_last, rng);
  records[1].override_count = 12;
  check(uvl::bad_override_entry(records[1], cfg.pattern_last) == -1, "random table is good");

  const uvl::TableFault faults[] = {uvl::TableFault::kUnsorted, uvl::TableFault::kDuplicateGroup,
                                    uvl::TableFault::kPatternBeyondLast, uvl::TableFault::kStrayBits};
  const char* names[] = {"unsorted", "duplicate group", "pattern beyond PATTERN_LAST", "stray bits"};
  for (int n = 0; n < 4; n++) {
    auto broken = records;
    uvl::break_override_table(broken[1], faults[n], cfg.pattern_last, rng);
    uvl::place_tables(broken);
    const auto prediction = uvl::predict(cfg, broken, part);
    const auto scan = uvl::scan_image(uvl::build_image(broken, 2), cfg);
    check(uvl::bad_override_entry(broken[1], cfg.pattern_last) >= 0 && prediction.result == uvl::kResultBistFault &&
              prediction.cause == uvl::kCauseBadRecordField && prediction.bad_table_interval == 1 &&
              scan.cause == uvl::kCauseBadRecordField && scan.bad_record == 1,
          std::string("broken table, ") + names[n]);
  }

  // Hand-made: two entries of pattern 2 in group 4
  uvl::IntervalRecord record;
  record.overrides = {{1, 4, 0, 0}, {2, 4, 0, 0}, {2, 3, 0, 0}, {2, 4, 0, 0}};
  record.override_count = 4;
  check(uvl::bad_override_entry(record, 5) == 3, "duplicate group found at its entry");
  record.override_count = 3;
  check(uvl::bad_override_entry(record, 5) == -1, "only COUNT entries are read");
}

// Diagnostics

void check_diagnostics() {
  uvl::RunConfig cfg;
  cfg.interval_last = 2;
  cfg.pattern_last = 19;
  cfg.shift_len = 5;
  cfg.diag_en = true;
  uvl::PartitionConfig part;
  part.length = 5;
  part.logic_seed = 77;
  auto records = make_records(3);
  records[1].low_toggle = 3;
  records[1].overrides = {{4, 6, 0xFFFFFFFF, 0}};
  uvl::good_signatures(cfg, records, part);
  uvl::good_diag_table(cfg, records, part);
  uvl::place_tables(records);
  check(records[0].diag_addr != 0 && records[1].diag_table.size() == 20, "diagnostic tables placed");

  // A fault clean run re-runs nothing
  const auto clean = uvl::predict(cfg, records, part);
  check(clean.result == uvl::kResultPass && clean.diag_run == 0 && clean.fifo.empty(), "no re-run on a pass");

  // Stuck-at in interval 1: the expected pushes come from a flat run of the faulty partition
  uvl::PartitionConfig faulty = part;
  faulty.faults = {{uvl::Fault::STUCK1, 200, 2, 0, 1 << 30}, {uvl::Fault::STUCK0, 201, 2, 0, 1 << 30}};
  cfg.interval_last = 1;
  const auto prediction = uvl::predict(cfg, records, faulty);
  uvl::RunConfig flat_cfg = cfg;
  const FlatRun flat = flat_run(flat_cfg, records, faulty);
  std::vector<uvl::DiagEntry> expected;
  for (int i = 0; i < 2; i++) {
    if (flat.signatures[i] == records[i].signature) continue;
    for (int p = 0; p < 20; p++) {
      const uint64_t seen = flat.words[i * 20 + p], good = records[i].diag_table[p];
      if (seen != good) expected.push_back({i, p, static_cast<uint32_t>((seen ^ good) >> 32)});
    }
  }
  check(!expected.empty() && prediction.diag_pushes == expected, "fail FIFO pushes against a flat run");
  const size_t kept = std::min<size_t>(expected.size(), 16);
  check(prediction.fifo.size() == kept &&
            prediction.fifo_dropped == static_cast<uint32_t>(expected.size() - kept) &&
            std::equal(prediction.fifo.begin(), prediction.fifo.end(), expected.begin()),
        "FIFO keeps the first 16 and counts the rest");
  check(uvl::fifo_status_register(prediction) == (kept | ((expected.size() - kept) << 16)),
        "FIFO_STATUS image");
  check(expected.size() > 16, "the fault overflows the FIFO");
  uint32_t rerun = 0;
  for (int i = 0; i < 2; i++) {
    if (prediction.interval_class[i] == uvl::kResultFail) rerun |= 1u << i;
  }
  check(rerun != 0 && prediction.diag_run == rerun && prediction.diag_clean == 0, "DIAG_RUN.RERUN of failed intervals");
  check(uvl::fifo_head_register({3, 17, 5}) == (1u | (3u << 8) | (17u << 16)), "FIFO_HEAD image");

  // The re-run adds P + 1 windows and changes no signature
  uvl::RunConfig no_diag = cfg;
  no_diag.diag_en = false;
  const auto plain = uvl::predict(no_diag, records, faulty);
  check(prediction.windows == plain.windows + 21 * __builtin_popcount(rerun) && prediction.signature == plain.signature &&
            prediction.last_signature == plain.last_signature && prediction.result == plain.result,
        "re-run adds P + 1 windows and leaves the log");

  // No table: NO_TABLE and no re-run
  auto no_table = records;
  for (auto& record : no_table) record.diag_table.clear();
  uvl::place_tables(no_table);
  const auto untabled = uvl::predict(cfg, no_table, faulty);
  check(untabled.diag_run == (rerun << 16) && untabled.diag_pushes.empty() && untabled.windows == plain.windows,
        "interval without a table is not re-run");

  // A fault that is gone by the re-run leaves it clean
  uvl::PartitionConfig early = part;
  early.faults = {{uvl::Fault::STUCK1, 3, 1, 0, 19}, {uvl::Fault::STUCK0, 4, 1, 0, 19}};
  uvl::RunConfig one = cfg;
  one.interval_last = 0;
  const auto transient = uvl::predict(one, records, early);
  check(transient.interval_class[0] == uvl::kResultFail && transient.diag_run == 1 && transient.diag_clean == 1 &&
            transient.fifo.empty(),
        "clean re-run sets DIAG_CLEAN");

  // STOP_ON_FAIL stops after the re-run's last unload
  uvl::RunConfig stop = cfg;
  stop.interval_last = 2;
  stop.stop_on_fail = true;
  uvl::PartitionConfig first_interval = part;
  first_interval.faults = {{uvl::Fault::STUCK1, 3, 1, 0, 1 << 30}, {uvl::Fault::STUCK0, 4, 1, 0, 1 << 30}};
  const auto stopped = uvl::predict(stop, records, first_interval);
  check(stopped.interval_class[0] == uvl::kResultFail && stopped.interval_class[1] == uvl::kResultNone &&
            stopped.windows == 2 * 21 && stopped.diag_run == 1,
        "STOP_ON_FAIL after the re-run");

  // Retries come first, the re-run follows the last attempt
  uvl::RunConfig retry = stop;
  retry.retry_limit = 2;
  const auto retried = uvl::predict(retry, records, first_interval);
  check(retried.retries[0] == 2 && retried.windows == 4 * 21 && retried.diag_rerun_windows.size() == 1 &&
            retried.diag_rerun_windows[0] == 3 * 21,
        "re-run after the last retry");
}

// X tracking

void check_x_tracking() {
  uvl::RunConfig cfg;
  cfg.interval_last = 0;
  cfg.pattern_last = 3;
  cfg.shift_len = 4;
  uvl::PartitionConfig part;
  part.length = 4;
  part.xs = {{70, 1, 2, 2}};
  auto records = make_records(1);
  records[0].cap = uvl::CaptureCfg{1, 1, true, 0};  // both domains on one edge, so the X stays in its flop
  uvl::set_bit(records[0].mask, 70, true);
  auto masked = uvl::predict(cfg, records, part);
  check(!masked.x_reached_misr && masked.x_misr_bits[0] == 0, "masked X reaches no MISR bit");

  // Override of pattern 2 opens chain 70 again
  records[0].overrides = {{2, 1, 0, 0}};
  uvl::place_tables(records);
  auto opened = uvl::predict(cfg, records, part);
  // Flop 1 of chain 70 leaves at shift 2 of pattern 2's unload, and the MISR
  // goes on through the rest of it and pattern 3's unload
  uint64_t taint = 0;
  for (int shift = 0; shift < 8; shift++) {
    uint64_t rows = shift == 2 ? column_mask(70) : 0;
    taint = (taint << 1) | ((taint >> 63) ? 0x1Bull : 0) | rows;
  }
  check(opened.x_reached_misr && opened.x_misr_bits[0] == taint, "override that opens an X chain taints its MISR bits");

  // The same override on another pattern keeps it out
  records[0].overrides = {{1, 1, 0, 0}};
  check(!uvl::predict(cfg, records, part).x_reached_misr, "override on another pattern keeps the X out");
}

// Manufacturing registers and outputs

void check_manufacturing_masks() {
  uvl::MfgConfig mfg;
  mfg.mask[2] = 0x8000000000000001ull;
  mfg.overrides = {{5, 2, 0x10, }, {7, 3, 1, }, {5, 2, 0x20, }};
  check(uvl::mfg_unload_mask(mfg, 5)[2] == 0x20 && uvl::mfg_unload_mask(mfg, 6)[2] == mfg.mask[2] &&
            uvl::mfg_unload_mask(mfg, 7)[3] == 1,
        "higher-numbered MFG entry wins");
  const auto writes = uvl::mfg_register_writes(mfg);
  bool found_mask = false, found_sel = false, found_count = false;
  for (const auto& write : writes) {
    found_mask |= write.first == 0x110 && write.second == 1u;
    found_mask &= !(write.first == 0x114 && write.second != 0x80000000u);
    found_sel |= write.first == 0x190 && write.second == (7u | (3u << 12));
    found_count |= write.first == 0x140 && write.second == 3;
  }
  check(found_mask && found_sel && found_count, "MFG register writes");

  // An X source that no mask covers is marked on the outputs it reaches
  uvl::RunConfig cfg;
  cfg.mode = 1;
  cfg.pattern_last = 3;
  cfg.shift_len = 3;
  uvl::PartitionConfig part;
  part.length = 3;
  part.xs = {{9, 0, 1, 1}};
  std::vector<uint8_t> streams(200, 0x5C);
  const auto open = uvl::predict_manufacturing(cfg, uvl::MfgConfig{}, part, streams);
  const int slot = open.frame.shift_slot(2, 2) + 2;
  check(open.x_slots == std::vector<int>{slot} && open.tester_so_x[slot] == uvl::tester_outputs(column_mask(9)),
        "unmasked X marked two slots after its shift");
  uvl::MfgConfig cover;
  cover.overrides = {{1, 0, uint64_t{1} << 9}};
  const auto covered = uvl::predict_manufacturing(cfg, cover, part, streams);
  check(!covered.x_reached_outputs, "MFG override covers the X of its pattern");
}

// Compressed patterns

void check_solver() {
  std::mt19937_64 rng(11);
  for (int length : {1, 8, 40}) {
    uvl::RunConfig cfg;
    cfg.mode = 1;
    cfg.interval_last = 1;
    cfg.pattern_last = 15;
    cfg.shift_len = length;
    const std::string name = "L=" + std::to_string(length) + " ";
    std::vector<uvl::TestCube> cubes;
    for (int w = 0; w < 32; w++) cubes.push_back(uvl::random_cube(length, length == 1 ? 6 : 24, rng));
    const auto solution = uvl::solve_compressed(cfg, cubes, 99);
    check(uvl::cube_misses(cfg, solution.encoded, solution.tester_si).empty(), name + "streams load every care bit");
    check(solution.unencodable.size() <= 4u, name + "most random cubes encode (" +
                                                                        std::to_string(32 - solution.unencodable.size()) +
                                                                        " of 32)");

    // A dropped cube fails on its own too, so it cannot be encoded at all
    bool intrinsic = true;
    for (int w : solution.unencodable) {
      std::vector<uvl::TestCube> alone(32);
      alone[w] = cubes[w];
      intrinsic &= uvl::solve_compressed(cfg, alone, 5).unencodable == std::vector<int>{w};
    }
    check(intrinsic, name + "dropped cubes cannot be encoded alone");

    // Loaded through the partition model, flop by flop
    uvl::PartitionConfig part;
    part.length = length;
    uvl::Partition partition(part);
    bool loaded = true;
    for (int w = 0; w < 32; w++) {
      for (const auto& si : uvl::mfg_window_loads(cfg, solution.tester_si, w)) partition.shift(si);
      for (const auto& bit : solution.encoded[w].bits) loaded &= partition.flop(bit.chain, bit.flop) == bit.value;
    }
    check(loaded, name + "care bits reach their flops");
  }

  // Opposite values on neighbouring chains one shift apart encode
  {
    uvl::RunConfig cfg;
    cfg.mode = 1;
    cfg.shift_len = 12;
    std::vector<uvl::TestCube> cubes(1);
    cubes[0].bits = {{285, 3, false}, {286, 2, true}};
    check(uvl::solve_compressed(cfg, cubes, 1).unencodable.empty(), "chains 285 and 286 one shift apart encode");
  }

  // Independent re-simulation of the ring for one window
  uvl::RunConfig cfg;
  cfg.mode = 1;
  cfg.pattern_last = 3;
  cfg.shift_len = 5;
  std::vector<uvl::TestCube> cubes(4);
  uvl::MfgSolution solution;
  for (int attempt = 0; attempt < 10; attempt++) {
    cubes[2] = uvl::random_cube(5, 12, rng);
    solution = uvl::solve_compressed(cfg, cubes, 7);
    if (solution.unencodable.empty()) break;
  }
  const auto frame = uvl::mfg_frame(cfg);
  uint64_t ring = 0;
  bool every = true;
  for (size_t slot = 0; slot < frame.kind.size(); slot++) {
    if (frame.kind[slot] == 'S' && frame.window[slot] == 2) {
      for (const auto& bit : cubes[2].bits) {
        if (4 - bit.flop != frame.shift[slot]) continue;
        every &= table_bit(ring, bit.chain) == bit.value;
      }
    }
    if (frame.kind[slot] == 'W' || frame.kind[slot] == 'S') {
      uint64_t inject = 0;
      for (int c = 0; c < 8; c++) {
        if ((solution.tester_si[slot] >> c) & 1u) inject |= (uint64_t{1} << (8 * c)) | (uint64_t{1} << (8 * c + 4));
      }
      ring = ((ring << 1) ^ ((ring >> 63) ? 0xB000000000000001ull : 0)) ^ inject;
    }
  }
  check(solution.unencodable.empty() && !cubes[2].bits.empty() && every, "care bits against a separate ring walk");

  // A contradictory cube and an oversized one are reported and dropped
  std::vector<uvl::TestCube> bad(4);
  bad[1].bits = {{3, 2, true}, {3, 2, false}};
  bad[2] = uvl::random_cube(5, 5 * 512, rng);
  bad[3] = uvl::random_cube(5, 10, rng);
  const auto dropped = uvl::solve_compressed(cfg, bad, 3);
  check(dropped.unencodable == std::vector<int>{1, 2} && dropped.encoded[1].bits.empty() &&
            uvl::cube_misses(cfg, dropped.encoded, dropped.tester_si).empty(),
        "unencodable cubes reported, the rest encoded");

  // Frame positions
  check(frame.shift_slot(0, 0) == 16 && frame.shift_slot(1, 0) == 16 + 5 + frame.capture_slots &&
            frame.kind.size() == static_cast<size_t>(16 + 5 * 5 + 4 * frame.capture_slots + 2),
        "slot frame positions");
}

// Fault cubes against the partition model's own capture

void check_fault_cubes() {
  std::mt19937_64 rng(3);
  uvl::PartitionConfig part;
  part.length = 12;
  part.logic_seed = 4242;
  int built = 0, right = 0;
  for (int n = 0; n < 40; n++) {
    const uvl::Fault fault{n % 2 ? uvl::Fault::STUCK1 : uvl::Fault::STUCK0, static_cast<int>(rng() % 256),
                           static_cast<int>(rng() % 12), 0, 1 << 30};
    const uvl::TestCube cube = uvl::fault_cube(part, fault, rng);
    if (cube.bits.empty()) continue;
    built++;
    uvl::Partition partition(part);
    std::vector<uvl::Bits512> loads(12);
    for (auto& load : loads)
      for (auto& word : load) word = rng();
    for (const auto& bit : cube.bits) uvl::set_bit(loads[11 - bit.flop], bit.chain, bit.value);
    for (const auto& load : loads) partition.shift(load);
    apply_capture(partition, uvl::CaptureCfg{}, 2);
    if (partition.flop(fault.chain, fault.flop) == (fault.kind == uvl::Fault::STUCK0)) right++;
  }
  check(built >= 30 && right == built, "fault cubes set the fault-free value against the stuck one (" +
                                           std::to_string(right) + " of " + std::to_string(built) + ")");
}

// Tester model against a block that follows the slot timing exactly

struct SyntheticRun {
  int mismatches = 0;
  int skipped = 0;
  int off_grid = 0;
  int stray = 0;
  bool aligned = false;
  bool finished = false;
  bool drive_ok = true;
  std::set<int> sync_inputs;  // tester_si values seen in the sync slots
  uint64_t first_edge = 0;
};

// The block's tester_so changes at edge E_m + 2, or one edge later from slot
// 4 on when late is set, and the tester_si seen by edges E_n to E_n + 2 of a
// warm-up or shift slot must be slot n's bits. A stray 0xA5 before the run
// stands for 4 edges from edge stray_cycle when that is not 0.
SyntheticRun synthetic_run(const uvl::ManufacturingPrediction& prediction, const std::vector<uint8_t>& streams,
                           const std::vector<uint8_t>& outputs, uint64_t first_edge, int late,
                           uint64_t stray_cycle = 0) {
  uvl::Tester tester(prediction, streams);
  SyntheticRun run;
  uint8_t si = 0;
  const uint64_t slots = outputs.size() + 10;
  for (uint64_t cycle = 1; cycle < first_edge + 4 * slots; cycle++) {
    // tester_si as this edge samples it
    if (cycle >= first_edge) {
      const uint64_t offset = cycle - first_edge;
      const size_t slot = offset / 4;
      const char kind = slot < prediction.frame.kind.size() ? prediction.frame.kind[slot] : static_cast<char>(uvl::kSlotTail);
      if (offset % 4 <= 2 && (kind == uvl::kSlotWarmUp || kind == uvl::kSlotShift) && si != streams[slot])
        run.drive_ok = false;
      if (kind == uvl::kSlotSync) run.sync_inputs.insert(si);
    }
    uint8_t so = 0;
    if (stray_cycle && cycle >= stray_cycle && cycle < stray_cycle + 4) so = 0xA5;
    if (cycle >= first_edge + 2) {
      size_t slot = (cycle - first_edge - 2) / 4;
      if (late && slot >= 4 && (cycle - first_edge - 2) % 4 == 0) slot--;
      if (slot < outputs.size()) so = outputs[slot];
    }
    si = tester.edge(cycle, so);
  }
  run.mismatches = static_cast<int>(tester.mismatches().size());
  run.skipped = tester.x_bits_skipped();
  run.off_grid = tester.off_grid_changes();
  run.stray = tester.stray_edges();
  run.aligned = tester.aligned();
  run.finished = tester.finished();
  run.first_edge = tester.slot_edge(0);
  return run;
}

void check_tester() {
  uvl::RunConfig cfg;
  cfg.mode = 1;
  cfg.pattern_last = 4;
  cfg.shift_len = 6;
  cfg.mfg_capture = uvl::CaptureCfg{2, 2, false, 3};
  uvl::PartitionConfig part;
  part.length = 6;
  part.xs = {{17, 2, 1, 1}};
  std::mt19937_64 rng(8);
  std::vector<uvl::TestCube> cubes;
  for (int w = 0; w < 5; w++) cubes.push_back(uvl::random_cube(6, 8, rng));
  const auto solution = uvl::solve_compressed(cfg, cubes, 4);
  const auto prediction = uvl::predict_manufacturing(cfg, uvl::MfgConfig{}, part, solution.tester_si);
  check(prediction.x_reached_outputs, "tester check has an X slot");

  const auto clean = synthetic_run(prediction, solution.tester_si, prediction.tester_so, 101, 0);
  check(clean.aligned && clean.first_edge == 101 && clean.finished && clean.mismatches == 0 && clean.off_grid == 0 &&
            clean.stray == 0,
        "tester aligns to the sync sequence and strobes every slot clean");
  check(clean.drive_ok, "tester drives each warm-up and shift slot's bits from E_n to E_n + 2");
  check(clean.sync_inputs.size() > 8, "tester drives changing bits in the sync slots");
  int x_bits = 0;
  for (int x_slot : prediction.x_slots) x_bits += __builtin_popcount(prediction.tester_so_x[static_cast<size_t>(x_slot)]);
  check(clean.skipped == x_bits, "tester skips exactly the X bits");

  // One wrong bit outside the X marks is one mismatch, a wrong X bit none
  auto wrong = prediction.tester_so;
  const int slot = prediction.frame.shift_slot(3, 1) + 2;
  wrong[static_cast<size_t>(slot)] ^= 0x10;
  const int x_slot = prediction.x_slots[0];
  wrong[static_cast<size_t>(x_slot)] ^= prediction.tester_so_x[static_cast<size_t>(x_slot)];
  const auto seen = synthetic_run(prediction, solution.tester_si, wrong, 64, 0);
  check(seen.mismatches == 1, "tester reports a wrong bit and ignores a wrong X bit");

  // A wrong sync word and a nonzero warm-up slot are mismatches too
  auto sync = prediction.tester_so;
  sync[5] = 0x5B;
  sync[12] = 0x01;
  const auto bad_sync = synthetic_run(prediction, solution.tester_si, sync, 64, 0);
  check(bad_sync.aligned && bad_sync.first_edge == 64 && bad_sync.mismatches == 2,
        "tester compares the sync and warm-up slots");

  // A lone 0xA5 before the run neither aligns the tester nor passes unseen
  const auto stray = synthetic_run(prediction, solution.tester_si, prediction.tester_so, 80, 0, 30);
  check(stray.aligned && stray.first_edge == 80 && stray.mismatches == 0 && stray.stray == 4,
        "tester skips a lone 0xA5 and counts it as stray");

  // Output changes one edge late leave the grid
  const auto late = synthetic_run(prediction, solution.tester_si, prediction.tester_so, 64, 1);
  check(late.off_grid > 0, "tester flags tester_so changes off its grid");
}

// Top-up intervals, recomputed bit by bit: the ring as a bit array with its
// feedback taps, the injection on bits 8c and 8c + 4, and the phase shifter
// from the taps of the constant table

using RingBits = std::array<bool, 64>;

RingBits ring_bits(uint64_t value) {
  RingBits bits{};
  for (int n = 0; n < 64; n++) bits[size_t(n)] = (value >> n) & 1u;
  return bits;
}

// x^64 + x^63 + x^61 + x^60 + 1: bit 63 feeds back into bits 0, 60, 61, 63
RingBits bitwise_step(const RingBits& ring) {
  RingBits next{};
  const bool out = ring[63];
  for (int n = 63; n > 0; n--) next[size_t(n)] = ring[size_t(n - 1)];
  next[0] = out;
  next[60] = next[60] != out;
  next[61] = next[61] != out;
  next[63] = next[63] != out;
  return next;
}

bool bitwise_chain(const RingBits& ring, int chain) {
  const auto& taps = uvl_tables::kPhaseShifterTaps[chain];
  return ring[size_t(taps[0])] != (ring[size_t(taps[1])] != ring[size_t(taps[2])]);
}

bool stream_bit(const std::vector<uint64_t>& stream, long bit) {
  return (stream[size_t(bit / 64)] >> (bit % 64)) & 1u;
}

// chain_si[p][k] of an interval, one bit per chain
std::vector<std::vector<std::vector<bool>>> bitwise_loads(const uvl::RunConfig& cfg, const uvl::IntervalRecord& record) {
  const int length = cfg.shift_len, channels = record.topup_channels;
  std::vector<std::vector<std::vector<bool>>> loads;
  RingBits ring = ring_bits(record.seed);
  for (int p = 0; p <= cfg.pattern_last; p++) {
    loads.emplace_back();
    for (int k = 0; k < length; k++) {
      const bool deterministic = p < record.topup_patterns;
      if (deterministic) {
        ring = bitwise_step(ring);
        const long slot = long(p) * length + k;
        for (int c = 0; c < channels; c++) {
          const bool bit = stream_bit(record.stream, slot * channels + c);
          ring[size_t(8 * c)] = ring[size_t(8 * c)] != bit;
          ring[size_t(8 * c + 4)] = ring[size_t(8 * c + 4)] != bit;
        }
      }
      std::vector<bool> si(uvl::kNumChains);
      for (int chain = 0; chain < uvl::kNumChains; chain++) si[size_t(chain)] = bitwise_chain(ring, chain);
      loads.back().push_back(si);
      if (!deterministic) ring = bitwise_step(ring);
    }
  }
  return loads;
}

uvl::IntervalRecord random_topup_record(const uvl::RunConfig& cfg, int patterns, int channels, std::mt19937_64& rng) {
  uvl::IntervalRecord record;
  record.seed = rng();
  record.topup_patterns = patterns;
  record.topup_channels = channels;
  record.stream.resize(size_t(uvl::stream_words_needed(patterns, cfg.shift_len, channels)));
  for (auto& word : record.stream) word = rng();
  record.stream.back() &= ~uvl::stream_leftover_mask(patterns, cfg.shift_len, channels);
  return record;
}

bool loads_match(const uvl::RunConfig& cfg, const uvl::IntervalRecord& record) {
  const auto model = uvl::topup_loads(cfg, record);
  const auto independent = bitwise_loads(cfg, record);
  for (int p = 0; p <= cfg.pattern_last; p++) {
    for (int k = 0; k < cfg.shift_len; k++) {
      for (int chain = 0; chain < uvl::kNumChains; chain++) {
        if (uvl::bit_of(model[size_t(p)][size_t(k)], chain) != independent[size_t(p)][size_t(k)][size_t(chain)])
          return false;
      }
    }
  }
  return true;
}

// Signature of a one-interval run, from the independent loads: each window
// unloads the pattern before while it loads its own, the capture follows
// every loading window, and the flush window shifts in zeros
uint64_t independent_signature(const uvl::RunConfig& cfg, const uvl::IntervalRecord& record,
                               const uvl::PartitionConfig& part_cfg) {
  const auto loads = bitwise_loads(cfg, record);
  uvl::Partition part(part_cfg);
  part.reset();
  part.set_x_seed(cfg.x_seed);
  uint64_t misr = 0;
  const int patterns = cfg.pattern_last + 1;
  for (int w = 0; w <= patterns; w++) {
    for (int k = 0; k < cfg.shift_len; k++) {
      if (w > 0) {
        uvl::Bits512 response = part.so();
        for (int n = 0; n < uvl::kChainGroups; n++) response[size_t(n)] &= ~record.mask[size_t(n)];
        misr = uvl::misr_step(misr, uvl::compact(response));
      }
      uvl::Bits512 si{};
      if (w < patterns) {
        for (int chain = 0; chain < uvl::kNumChains; chain++) uvl::set_bit(si, chain, loads[size_t(w)][size_t(k)][size_t(chain)]);
      }
      part.shift(si);
    }
    if (w == patterns) break;
    part.set_test_points(record.tp_word, true);
    for (const auto& pulse : uvl::capture_schedule(record.cap, 2)) part.capture_edge(pulse.pulse_a, pulse.pulse_b);
    part.end_capture();
  }
  return misr;
}

void check_topup_loads() {
  std::mt19937_64 rng(151);
  bool all = true;
  for (int length : {1, 5, 16}) {
    for (int channels : {1, 2, 4, 8}) {
      uvl::RunConfig cfg;
      cfg.shift_len = length;
      cfg.pattern_last = 3;
      const int patterns = 1 + int(rng() % 4);
      const uvl::IntervalRecord record = random_topup_record(cfg, patterns, channels, rng);
      all = all && loads_match(cfg, record);
    }
  }
  check(all, "top-up loads equal a bit-by-bit ring with injection, L 1, 5, 16 and C 1, 2, 4, 8");

  // The first load is L(step(SEED) ^ inject_0)
  uvl::RunConfig cfg;
  cfg.shift_len = 4;
  cfg.pattern_last = 1;
  uvl::IntervalRecord record = random_topup_record(cfg, 1, 8, rng);
  const auto loads = uvl::topup_loads(cfg, record);
  const uint64_t first = uvl::ring_step(record.seed) ^ uvl::injection_bits(uint8_t(record.stream[0] & 0xFF));
  check(loads[0][0] == uvl::phase_shift(first), "first top-up load is L(step(SEED) ^ inject_0)");
  // The tail's first shift loads the ring that the last slot left
  uint64_t ring = record.seed;
  for (int slot = 0; slot < 4; slot++) ring = uvl::ring_step(ring) ^ uvl::injection_bits(uvl::stream_slot_bits(record, slot));
  check(loads[1][0] == uvl::phase_shift(ring) && loads[1][1] == uvl::phase_shift(uvl::ring_step(ring)),
        "pseudo-random tail continues from the last deterministic slot");
  record.topup_patterns = 0;
  record.stream.clear();
  check(uvl::topup_loads(cfg, record)[0][0] == uvl::phase_shift(record.seed), "pseudo-random interval loads L(SEED) first");

  // predict() against a signature from the independent loads
  for (int channels : {1, 8}) {
    uvl::RunConfig run;
    run.shift_len = 12;
    run.pattern_last = 3;
    uvl::PartitionConfig part;
    part.length = 12;
    part.logic_seed = 77 + uint64_t(channels);
    std::vector<uvl::IntervalRecord> records(1, random_topup_record(run, 3, channels, rng));
    records[0].cap = uvl::CaptureCfg{2, 3, false, 2};
    const uvl::RunPrediction prediction = uvl::predict(run, records, part);
    check(prediction.signature[0] == independent_signature(run, records[0], part),
          "predict() signature of a top-up interval equals the independent one, C " + std::to_string(channels));
    check(prediction.stream_status == uvl::stream_status_register(uvl::stream_length(records[0]), 0, false),
          "STREAM_STATUS after a run ending in a top-up interval, C " + std::to_string(channels));
  }
}

void check_topup_solver() {
  std::mt19937_64 rng(152);
  uvl::RunConfig cfg;
  cfg.shift_len = 16;
  cfg.pattern_last = 3;
  cfg.interval_last = 0;
  std::vector<uvl::TestCube> cubes;
  for (int p = 0; p < 3; p++) cubes.push_back(uvl::random_cube(16, 40, rng));

  for (int channels : {1, 2, 4, 8}) {
    const int care = channels == 1 ? 20 : 40;
    std::vector<uvl::TestCube> set;
    for (int p = 0; p < 3; p++) set.push_back(uvl::random_cube(16, care, rng));
    const uvl::TopupSolution solution = uvl::solve_topup(cfg, set, rng(), channels);
    uvl::IntervalRecord record;
    uvl::apply_topup(record, solution);
    bool loaded = solution.left_out.empty();
    const auto loads = bitwise_loads(cfg, record);
    for (size_t p = 0; p < set.size(); p++)
      for (const auto& bit : set[p].bits)
        loaded = loaded && loads[p][size_t(cfg.shift_len - 1 - bit.flop)][size_t(bit.chain)] == bit.value;
    check(loaded && uvl::topup_misses(cfg, record, set).empty(),
          "solver loads every care bit at C " + std::to_string(channels) + " (bit by bit and topup_misses)");
    check(int(solution.stream.size()) == uvl::stream_words_needed(3, 16, channels) &&
              uvl::stream_leftover_bits(record, 16) == 0,
          "solver stream has the rule's length and zero left-over bits, C " + std::to_string(channels));
  }

  // Smallest C: 40 bits a cube do not fit 64 + 16 variables a pattern
  const uvl::TopupSolution picked = uvl::solve_topup(cfg, cubes, 5);
  const uvl::TopupSolution smaller = uvl::solve_topup(cfg, cubes, 5, picked.channels / 2 ? picked.channels / 2 : 1);
  check(picked.left_out.empty() && (picked.channels == 1 || !smaller.left_out.empty()),
        "solver picks the smallest C that encodes every cube (C " + std::to_string(picked.channels) + ")");

  // Too many care bits: left out and reported, the rest still loaded
  std::vector<uvl::TestCube> heavy = cubes;
  heavy.push_back(uvl::random_cube(16, 600, rng));
  const uvl::TopupSolution left = uvl::solve_topup(cfg, heavy, 9, 8);
  uvl::IntervalRecord record;
  uvl::apply_topup(record, left);
  bool only_left_out = !left.left_out.empty();
  for (const auto& miss : uvl::topup_misses(cfg, record, heavy))
    only_left_out = only_left_out && std::count(left.left_out.begin(), left.left_out.end(), miss.first) == 1;
  check(only_left_out && left.encoded[3].bits.empty(), "unencodable cube left out and reported, the others loaded");

  // Split: the halves go to the cube's pattern and a new one
  std::vector<uvl::TestCube> pair = {uvl::random_cube(16, 40, rng), uvl::random_cube(16, 300, rng)};
  const uvl::TopupSolution split = uvl::solve_topup(cfg, pair, 11, 1, true);
  uvl::apply_topup(record, split);
  check(split.patterns == 3 && split.source == std::vector<int>{0, 1, 1} &&
            uvl::topup_misses(cfg, record, split.encoded).empty(),
        "split halves a cube into its own pattern and a new one within P");

  // Free variables follow the fill seed
  check(uvl::solve_topup(cfg, cubes, 5).seed == picked.seed && uvl::solve_topup(cfg, cubes, 6).stream != picked.stream,
        "free variables come from the fill seed");
}

void check_topup_rules() {
  uvl::RunConfig cfg;
  cfg.shift_len = 200;
  cfg.pattern_last = 255;
  auto word = [](uint64_t d, uint64_t c, uint64_t address, uint64_t length) {
    return d | c << 16 | address << 32 | length << 48;
  };
  // D*L*C = 3 * 200 * 1 = 600 bits, 10 words (576 < 600 <= 640)
  check(uvl::topup_word_cause(word(3, 1, 0x100, 10), 0, cfg) == 0, "length rule holds at ceil(D*L*C/64)");
  check(uvl::topup_word_cause(word(3, 1, 0x100, 9), 0, cfg) == uvl::kCauseBadRecordField, "one word short is a bad record");
  check(uvl::topup_word_cause(word(3, 1, 0x100, 11), 0, cfg) == uvl::kCauseBadRecordField, "one word long is a bad record");
  // 8 * 200 * 8 = 12800 bits, exactly 200 words
  check(uvl::topup_word_cause(word(8, 8, 0x100, 200), 0, cfg) == 0, "length rule at a whole number of words");
  check(uvl::topup_word_cause(word(8, 8, 0x100, 201), 0, cfg) == uvl::kCauseBadRecordField,
        "a whole number of words plus one is a bad record");
  check(uvl::stream_leftover_mask(8, 200, 8) == 0 && uvl::stream_leftover_mask(3, 200, 1) == ~uint64_t{0} << 24,
        "left-over bits from D*L*C - 64*(LEN-1) to 63");
  check(uvl::topup_word_cause(word(256, 1, 0, 800), 0, cfg) == 0, "D = P is legal");
  check(uvl::topup_word_cause(word(257, 1, 0, 804), 0, cfg) == uvl::kCauseBadRecordField, "D = P + 1 is a bad record");
  for (uint64_t c : {0, 3, 5, 9, 15})
    check(uvl::topup_word_cause(word(1, c, 0x100, 4), 0, cfg) == uvl::kCauseBadRecordField,
          "C = " + std::to_string(c) + " is a bad record");
  check(uvl::topup_word_cause(word(1, 1, 0x10000 - 4, 4), 0, cfg) == 0, "stream ending at the last OTP word");
  check(uvl::topup_word_cause(word(1, 1, 0x10000 - 3, 4), 0, cfg) == uvl::kCauseBadRecordField,
        "stream running past the OTP is a bad record");
  check(uvl::topup_word_cause(word(1, 1, 0x100, 4), 1, cfg) == uvl::kCauseBadRecordField,
        "LOW_TOGGLE with a top-up word is a bad record");
  check(uvl::topup_word_cause(word(1, 1, 0x100, 4) | 1ull << 12, 0, cfg) == uvl::kCauseBadRecordField,
        "a stray bit of word 12 is a bad record");
  check(uvl::topup_word_cause(word(0, 0, 0x100, 0), 0, cfg) == uvl::kCauseBadRecordField &&
            uvl::topup_word_cause(0, 3, cfg) == 0,
        "D = 0 needs a word of 0, and then LOW_TOGGLE is free");
  uvl::RunConfig short_run = cfg;
  short_run.shift_len = 1;
  check(uvl::topup_word_cause(word(1, 1, 0x100, 1), 0, short_run) == 0 && uvl::stream_leftover_mask(1, 1, 1) == ~uint64_t{1},
        "a one-bit stream is one word with 63 left-over bits");

  // OTP rate figures from the window length
  const int with[] = {39, 34, 27, 19}, without[] = {257, 128, 64, 32};
  bool rates = true;
  for (int n = 0; n < 4; n++) {
    rates = rates && uvl::topup_rate_cycles(1 << n, true) == with[n] && uvl::topup_rate_cycles(1 << n, false) == without[n];
  }
  check(rates, "OTP rates 39, 34, 27, 19 and 257, 128, 64, 32 cycles from the 804-cycle window");

  // Image, scan and prediction
  uvl::RunConfig run;
  run.shift_len = 10;
  run.pattern_last = 3;
  run.interval_last = 1;
  std::mt19937_64 rng(153);
  std::vector<uvl::IntervalRecord> records(2);
  for (int i = 0; i < 2; i++) records[size_t(i)].index = i;
  check(uvl::image_version(records) == uvl::kHeaderVersion &&
            uvl::build_image(records, 2).data.count(uvl::kRecordBase + uvl::kRecordWordTopup) == 0,
        "image without top-up records is version 0x01 without word 12");
  records[1] = random_topup_record(run, 3, 1, rng);
  records[1].index = 1;
  uvl::place_tables(records);
  const uvl::OtpImage image = uvl::build_image(records, 2);
  const uint32_t base1 = uvl::kRecordBase + uvl::kRecordStride;
  check(image.word(0) == uvl::header_word(2, 0x02) && image.word(base1 + 12) == uvl::record_word12(records[1]) &&
            image.data.count(uvl::kRecordBase + 12) == 1 && image.word(uvl::kRecordBase + 12) == 0 &&
            image.word(records[1].stream_addr) == records[1].stream[0],
        "top-up image is version 0x02 with word 12 in every record and the stream");
  check(uvl::record_word12(records[1]) == (3ull | 1ull << 16 | uint64_t(records[1].stream_addr) << 32 | 1ull << 48),
        "word 12 fields");
  check(uvl::scan_image(image, run).cause == 0, "good top-up image scans clean");

  uvl::OtpImage leftover = image;
  leftover.put(records[1].stream_addr, records[1].stream[0] | 1ull << 30);
  uvl::OtpScan scan = uvl::scan_image(leftover, run);
  check(scan.cause == uvl::kCauseBadRecordField && scan.bad_record == 1, "a left-over bit set in the last word is cause 9");
  leftover.put(records[1].stream_addr, records[1].stream[0] ^ 1ull << 29);
  check(uvl::scan_image(leftover, run).cause == 0, "the last stream bit is data, not a left-over bit");

  uvl::OtpImage single = image;
  single.check[records[1].stream_addr] = uvl::secded_encode(records[1].stream[0]) ^ 0x01;
  check(uvl::scan_image(single, run).corrected_words == 1 && uvl::scan_image(single, run).cause == 0,
        "a corrected stream word is counted");
  uvl::OtpImage double_bit = image;
  double_bit.data[records[1].stream_addr] ^= 0x3;
  scan = uvl::scan_image(double_bit, run);
  check(scan.cause == uvl::kCauseOtpUncorrectable && scan.bad_record == 1, "an uncorrectable stream word is cause 8");
  uvl::OtpImage bad_word = image;
  bad_word.put(base1 + 12, uvl::record_word12(records[1]) + (1ull << 48));
  check(uvl::scan_image(bad_word, run).cause == uvl::kCauseBadRecordField, "a wrong STREAM_LEN in the image is cause 9");

  uvl::PartitionConfig part;
  part.length = 10;
  std::vector<uvl::IntervalRecord> broken = records;
  broken[1].stream[0] |= 1ull << 40;
  uvl::RunPrediction prediction = uvl::predict(run, broken, part);
  check(prediction.result == uvl::kResultBistFault && prediction.cause == uvl::kCauseBadRecordField &&
            prediction.bad_table_interval == 1,
        "predict() stops on left-over bits as a bad record");
  broken = records;
  broken[1].low_toggle = 2;
  check(uvl::predict(run, broken, part).bad_table_interval == 1, "predict() stops on LOW_TOGGLE in a top-up record");

  // Retry of a top-up interval: the second attempt loads the same patterns
  uvl::RunConfig retry = run;
  retry.retry_limit = 1;
  uvl::good_signatures(retry, records, part);
  part.faults = {uvl::Fault{uvl::Fault::STUCK1, 3, 4, 4, 7}};
  uvl::PartitionConfig probe = part;
  bool intermittent = false;
  for (int chain = 0; chain < 64 && !intermittent; chain++) {
    probe.faults[0].chain = chain;
    prediction = uvl::predict(retry, records, probe);
    intermittent = prediction.interval_class[1] == uvl::kResultIntermittent &&
                   prediction.attempt_signatures[1].size() == 2 &&
                   prediction.attempt_signatures[1][1] == records[1].signature;
  }
  check(intermittent, "a retry of a top-up interval reloads its patterns and passes");

  // Register
  uvl::RegisterModel regs;
  uint32_t value = 1;
  check(uvl::RegisterModel::is_mapped(uvl::kRegStreamStatus) && regs.read(uvl::kSideApb, uvl::kRegStreamStatus, value) &&
            !regs.write(uvl::kSideApb, uvl::kRegStreamStatus, 1),
        "STREAM_STATUS is mapped and read-only");
  check(uvl::kCauseStreamParity == 1u << 22 && uvl::kCauseStreamLength == 1u << 23, "causes 22 and 23");
}

}  // namespace

void check_start_wait() {
  using uvl::StartWaitEnd;
  const int slack = 8;
  check(uvl::predict_start_wait(60, 0, -1, slack).end == StartWaitEnd::kRequest,
        "START with every port in Q_RUN requests");
  check(uvl::predict_start_wait(60, 52, -1, slack).end == StartWaitEnd::kRequest,
        "a return slack cycles before the bound requests");
  check(uvl::predict_start_wait(60, 56, -1, slack).end == StartWaitEnd::kUndecided,
        "a return within slack of the bound is undecided");
  const uvl::StartWaitPrediction late = uvl::predict_start_wait(60, 480, -1, slack);
  check(late.end == StartWaitEnd::kTimeout && late.result == uvl::kResultBistFault &&
            late.cause == uvl::kCauseQchTimeout,
        "a late return is a BIST fault with the Q-channel timeout alone");
  const uvl::StartWaitPrediction abort = uvl::predict_start_wait(1000, 480, 30, slack);
  check(abort.end == StartWaitEnd::kAbort && abort.result == uvl::kResultAborted &&
            abort.cause == uvl::kCauseAbortQuiesce,
        "an ABORT in the wait ends aborted with cause 18 alone");
  check(uvl::predict_start_wait(60, 480, 58, slack).end == StartWaitEnd::kUndecided,
        "an ABORT at the bound is undecided");
  check(uvl::predict_start_wait(60, 20, 100, slack).end == StartWaitEnd::kRequest,
        "an ABORT after the request leaves the wait to the request");
}

int main() {
  check_tables();
  check_separation();
  check_steps();
  check_secded();
  check_capture();
  check_image();
  check_run_structure();
  check_retry();
  check_test_point_gates();
  check_test_point_runs();
  check_missed_commit_and_log_clear();
  check_result_codes();
  check_run_lock();
  check_x();
  check_scan();
  check_manufacturing();
  check_diag();
  check_low_toggle_selector();
  check_low_toggle_and_overrides();
  check_broken_tables();
  check_diagnostics();
  check_x_tracking();
  check_manufacturing_masks();
  check_solver();
  check_fault_cubes();
  check_tester();
  check_topup_loads();
  check_topup_solver();
  check_topup_rules();
  check_start_wait();

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
