// Top-up error cases: bad top-up words and streams, stream read errors, stuck stream sites, flushes
#include <algorithm>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "seq_probe.h"
#include "tests.h"

namespace uvl {

namespace {

// Runs of three intervals of 4 patterns at L = 16, interval 2 top-up.
// Record 2 is read into the stage that interval 0 frees in its first
// window, so a bad record 2 stops the run after every port has accepted and
// before interval 2 starts.
constexpr int kLength = 16;
constexpr int kPatterns = 4;
constexpr int kIntervals = 3;
constexpr int kBadInterval = 2;
constexpr uint32_t kWdogOtp = 100;
constexpr uint32_t kWdogProgressMin = 64;

struct Topup {
  int patterns = 0;  // D, 0 for a pseudo-random interval
  int channels = 1;  // C
};

uint32_t record_address(int interval) {
  return kRecordBase + kRecordStride * uint32_t(interval);
}

// Word 12 from its fields, as the image format gives them
uint64_t topup_word(uint64_t patterns, uint64_t channels, uint64_t address, uint64_t length) {
  return (patterns & 0x1FF) | (channels & 0xF) << 16 | (address & 0xFFFF) << 32 |
         (length & 0xFFFF) << 48;
}

int words_needed(int patterns, int length, int channels) {
  return (patterns * length * channels + 63) / 64;
}

// Left-over bits of the last word of a stream of the rule's length
uint64_t leftover_mask(int patterns, int length, int channels) {
  int used = patterns * length * channels % 64;
  return used ? ~uint64_t(0) << used : 0;
}

void random_stream(IntervalRecord& record, const Topup& topup, int length, std::mt19937_64& rng) {
  record.topup_patterns = topup.patterns;
  record.topup_channels = topup.channels;
  record.stream.assign(size_t(words_needed(topup.patterns, length, topup.channels)), 0);
  for (uint64_t& word : record.stream) word = rng();
  record.stream.back() &= ~leftover_mask(topup.patterns, length, topup.channels);
}

// Records with random streams, placed after the tables, with the model's
// signatures
RunSpec topup_spec(uint64_t seed, std::mt19937_64& rng, const std::vector<Topup>& intervals,
                   int length = kLength, int patterns = kPatterns) {
  RunSpec spec = basic_spec(length, int(intervals.size()), patterns, seed);
  spec.records.resize(intervals.size());
  for (size_t i = 0; i < intervals.size(); ++i) {
    IntervalRecord& record = spec.records[i];
    record.index = int(i);
    record.cap = random_capture(rng);
    record.seed = rng() | 1;
    if (intervals[i].patterns) random_stream(record, intervals[i], length, rng);
  }
  place_tables(spec.records);
  make_records(spec, rng);
  return spec;
}

uint32_t stream_word(const RunSpec& spec, int interval, int word) {
  return spec.records[size_t(interval)].stream_addr + uint32_t(word);
}

bool pair_says_error(Harness& h) { return h.safe_err_p() && !h.safe_err_n(); }

// OTP addresses in request order, for a failing case
void print_reads(Harness& h) {
  std::printf("OTP reads:");
  for (size_t n = 0; n < h.otp.read_order.size() && n < 96; ++n)
    std::printf(" %04x", h.otp.read_order[n]);
  std::printf("%s\n", h.otp.read_order.size() > 96 ? " ..." : "");
}

// Cycle of the first request for one OTP address
class ReadWatch {
 public:
  ReadWatch(Harness& h, uint32_t address) : h_(h), address_(address) {
    h_.cycle_watch = [this] {
      if (!cycle_ && h_.otp.reads_of[address_] > 0) cycle_ = h_.cycle();
    };
  }
  ~ReadWatch() { h_.cycle_watch = nullptr; }
  uint64_t cycle() const { return cycle_; }

 private:
  Harness& h_;
  uint32_t address_;
  uint64_t cycle_ = 0;
};

// Progress seen at the partition, and the cycles since the last shift or
// capture pulse in which no OTP read was outstanding, which is what the
// progress watchdog counts. deadline() is the cycle at which that count
// first reached the watchdog setting.
class StallWatch {
 public:
  StallWatch(Harness& h, uint32_t wdog_progress) : h_(h), limit_(wdog_progress) {
    h_.cycle_watch = [this] { step(); };
  }
  ~StallWatch() { h_.cycle_watch = nullptr; }
  uint64_t deadline() const { return deadline_; }
  uint64_t pair_rise() const { return pair_rise_; }
  uint64_t last_event() const { return last_event_; }

 private:
  void step() {
    uint64_t event = std::max({h_.last_shift_cycle, h_.last_pulse_a_cycle, h_.last_pulse_b_cycle});
    if (event != last_event_) {
      last_event_ = event;
      idle_ = 0;
    } else if (!h_.otp.busy && !h_.rh_req_rise_count) {
      ++idle_;
    }
    if (!deadline_ && idle_ >= limit_) deadline_ = h_.cycle();
    if (!pair_rise_ && pair_says_error(h_)) pair_rise_ = h_.cycle();
  }

  Harness& h_;
  uint64_t limit_;
  uint64_t last_event_ = 0;
  uint64_t idle_ = 0;
  uint64_t deadline_ = 0;
  uint64_t pair_rise_ = 0;
};

void check_bound(Harness& h, const char* what, uint64_t from, uint64_t to, uint64_t bound) {
  long long cycles = (long long)to - (long long)from;
  std::printf("%s: %lld cycles (bound %llu)\n", what, cycles, (unsigned long long)bound);
  if (cycles > (long long)bound) h.error(std::string(what) + " over its bound");
}

// Bad top-up records

struct BadCase {
  std::string name;
  uint64_t word12;
  int low_toggle = 0;
};

// Record 2 carries D = 4, C = 2 (two words, none left over) unless a case
// rewrites word 12. Intervals 0 and 1 are pseudo-random, so the record
// checks do not depend on the injection path.
const Topup kGoodTopup{kPatterns, 2};
const std::vector<Topup> kBadRecordRun{{}, {}, kGoodTopup};

int run_bad_records(const TestContext& t, const std::vector<BadCase>& cases) {
  int errors = 0;
  for (size_t n = 0; n < cases.size(); ++n) {
    const BadCase& bad = cases[n];
    std::mt19937_64 rng(t.seed + n);
    RunSpec spec = topup_spec(t.seed, rng, kBadRecordRun);
    spec.records[kBadInterval].low_toggle = bad.low_toggle;
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    h.strict_timing = false;
    load_image(h, spec);
    const uint32_t address = record_address(kBadInterval) + kRecordWordTopup;
    h.otp.image.put(address, bad.word12);
    std::printf("--- %s, word 12 0x%016llx, LOW_TOGGLE %d\n", bad.name.c_str(),
                (unsigned long long)bad.word12, bad.low_toggle);

    OtpScan scan = scan_image(h.otp.image, spec.cfg);
    expect_eq(h, "model cause", scan.cause, kCauseBadRecordField);
    expect_eq(h, "model bad record", uint64_t(scan.bad_record), kBadInterval);

    h.power_on_reset();
    configure(h, spec);
    ReadWatch read(h, address);
    start(h);
    if (h.wait_for([&] { return h.rh_req(); }, 50000, "rh_req after the bad record")) {
      if (!read.cycle()) h.error("word 12 of the bad record was never read");
      check_bound(h, "word 12 read to rh_req", read.cycle(), h.rh_req_rise_cycle,
                  kHandoffBound + uint64_t(h.otp.latency));
    }
    expect_stopped_run(h, StopExpect{kResultBistFault, kCauseBadRecordField});
    if (h.shifts_this_run > uint64_t(kBadInterval * kPatterns * kLength))
      h.error("interval 2 shifted, so its record was used");
    int stream_reads = 0;
    for (int word = 0; word < int(spec.records[kBadInterval].stream.size()); ++word)
      stream_reads += h.otp.reads_of[stream_word(spec, kBadInterval, word)];
    std::printf("shifts %llu, reads of record 2's stream %d\n",
                (unsigned long long)h.shifts_this_run, stream_reads);
    if (h.errors()) {
      print_reads(h);
      std::printf("failing case: %s\n", bad.name.c_str());
    }
    errors += h.errors();
  }
  return errors;
}

// The good word 12 of record 2 with its placed stream
uint64_t good_word(const RunSpec& spec, const Topup& topup = kGoodTopup) {
  const IntervalRecord& record = spec.records[kBadInterval];
  return topup_word(uint64_t(topup.patterns), uint64_t(topup.channels), record.stream_addr,
                    uint64_t(words_needed(topup.patterns, kLength, topup.channels)));
}

// Stream address of record 2 as place_tables() gives it, from a spec built
// the same way
uint32_t placed_address(uint64_t seed) {
  std::mt19937_64 rng(seed);
  RunSpec spec = topup_spec(seed, rng, kBadRecordRun);
  return spec.records[kBadInterval].stream_addr;
}

std::string text(const char* format, long long a, long long b = 0) {
  char buffer[96];
  std::snprintf(buffer, sizeof buffer, format, a, b);
  return buffer;
}

int test_err_d_above_p(const TestContext& t) {
  const uint64_t address = placed_address(t.seed);
  std::vector<BadCase> cases;
  for (int d : {kPatterns + 1, 511})
    cases.push_back({text("D %lld with P %lld", d, kPatterns),
                     topup_word(uint64_t(d), 2, address, uint64_t(words_needed(d, kLength, 2)))});
  return run_bad_records(t, cases);
}

int test_err_d0_bits(const TestContext& t) {
  const uint64_t address = placed_address(t.seed);
  return run_bad_records(t, {
                                {"D 0 with C 1", topup_word(0, 1, 0, 0)},
                                {"D 0 with STREAM_ADDR", topup_word(0, 0, address, 0)},
                                {"D 0 with STREAM_LEN 1", topup_word(0, 0, 0, 1)},
                                {"D 0 with C, STREAM_ADDR and STREAM_LEN",
                                 topup_word(0, 2, address, 2)},
                                {"D 0 with bit 9", uint64_t(1) << 9},
                                {"D 0 with bit 31", uint64_t(1) << 31},
                            });
}

// Every C that is not 1, 2, 4 or 8, with a STREAM_LEN that meets the length
// rule for that C (C = 0 also breaks the length rule, as no length can meet it)
int test_err_channels(const TestContext& t) {
  const uint64_t address = placed_address(t.seed);
  std::vector<BadCase> cases;
  for (int c = 0; c < 16; ++c) {
    if (c == 1 || c == 2 || c == 4 || c == 8) continue;
    int length = std::max(1, words_needed(kPatterns, kLength, c));
    cases.push_back({text("C %lld, STREAM_LEN %lld", c, length),
                     topup_word(kPatterns, uint64_t(c), address, uint64_t(length))});
  }
  return run_bad_records(t, cases);
}

int test_err_stream_wrap(const TestContext& t) {
  return run_bad_records(t, {
                                {"C 2 at 0xFFFF, one word past", topup_word(kPatterns, 2, 0xFFFF, 2)},
                                {"C 8 at 0xFFF9, one word past", topup_word(kPatterns, 8, 0xFFF9, 8)},
                                {"C 8 at 0xFFFF, seven words past",
                                 topup_word(kPatterns, 8, 0xFFFF, 8)},
                            });
}

int test_err_len_zero(const TestContext& t) {
  const uint64_t address = placed_address(t.seed);
  return run_bad_records(t, {
                                {"D 4, C 2, STREAM_LEN 0", topup_word(kPatterns, 2, address, 0)},
                                {"D 1, C 1, STREAM_LEN 0", topup_word(1, 1, address, 0)},
                            });
}

int test_err_low_toggle(const TestContext& t) {
  const uint64_t address = placed_address(t.seed);
  std::vector<BadCase> cases;
  for (int share = 1; share < 8; ++share)
    cases.push_back({text("LOW_TOGGLE %lld with D %lld", share, kPatterns),
                     topup_word(kPatterns, 2, address, 2), share});
  return run_bad_records(t, cases);
}

int test_err_reserved(const TestContext& t) {
  const uint64_t word = topup_word(kPatterns, 2, placed_address(t.seed), 2);
  std::vector<BadCase> cases;
  for (int bit = 9; bit < 32; ++bit) {
    if (bit >= 16 && bit < 20) continue;
    cases.push_back({text("reserved bit %lld", bit), word | uint64_t(1) << bit});
  }
  return run_bad_records(t, cases);
}

// STREAM_LEN one word off the length rule: C = 2 needs 2 words, C = 8 needs 8
int run_len_off(const TestContext& t, int delta) {
  const uint64_t address = placed_address(t.seed);
  std::vector<BadCase> cases;
  for (int c : {2, 8}) {
    int length = words_needed(kPatterns, kLength, c) + delta;
    cases.push_back({text("C %lld, STREAM_LEN %lld", c, length),
                     topup_word(kPatterns, uint64_t(c), address, uint64_t(length))});
  }
  return run_bad_records(t, cases);
}

int test_err_len_short(const TestContext& t) { return run_len_off(t, -1); }
int test_err_len_long(const TestContext& t) { return run_len_off(t, 1); }

// A set left-over bit in the last stream word of record 2 (D = 3, C = 2, so
// bits 32 to 63 of word 1 are left over). The whole stream fits in the
// buffer, which reads it as soon as record 2 is staged, so the fault comes
// before interval 2.
int test_err_leftover(const TestContext& t) {
  int errors = 0;
  const Topup topup{3, 2};
  for (int bit : {32, 47, 63}) {
    std::mt19937_64 rng(t.seed + uint64_t(bit));
    RunSpec spec = topup_spec(t.seed, rng, {{}, {}, topup});
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    h.strict_timing = false;
    load_image(h, spec);
    const uint32_t last = stream_word(spec, kBadInterval, 1);
    if (!(leftover_mask(topup.patterns, kLength, topup.channels) >> bit & 1))
      h.error("test setup: bit " + std::to_string(bit) + " is not left over");
    h.otp.image.put(last, h.otp.image.word(last) | uint64_t(1) << bit);
    std::printf("--- left-over bit %d of stream word 0x%04x\n", bit, last);

    OtpScan scan = scan_image(h.otp.image, spec.cfg);
    expect_eq(h, "model cause", scan.cause, kCauseBadRecordField);
    expect_eq(h, "model bad record", uint64_t(scan.bad_record), kBadInterval);

    h.power_on_reset();
    configure(h, spec);
    ReadWatch read(h, last);
    start(h);
    if (h.wait_for([&] { return h.rh_req(); }, 50000, "rh_req after the left-over bit")) {
      if (!read.cycle()) h.error("the last stream word was never read");
      check_bound(h, "last word read to rh_req", read.cycle(), h.rh_req_rise_cycle,
                  kHandoffBound + uint64_t(h.otp.latency));
    }
    expect_stopped_run(h, StopExpect{kResultBistFault, kCauseBadRecordField});
    if (h.shifts_this_run > uint64_t(kBadInterval * kPatterns * kLength))
      h.error("interval 2 shifted before its stream's last word was checked");
    if (h.errors()) std::printf("failing case: left-over bit %d\n", bit);
    errors += h.errors();
  }
  return errors;
}

// Stream read errors

// Interval 0 has D = 4, C = 8 (8 words), so words 4 to 7 are read in its
// windows, after every port has accepted
const std::vector<Topup> kLongStream{{kPatterns, 8}, {}, {3, 2}};

int test_stream_single_bit(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = topup_spec(t.seed, rng, kLongStream);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  const std::vector<uint32_t> flipped = {stream_word(spec, 0, 0), stream_word(spec, 0, 5),
                                         stream_word(spec, 0, 7), stream_word(spec, 2, 0),
                                         stream_word(spec, 2, 1)};
  h.otp.data_flip[flipped[0]] = uint64_t(1) << (rng() % 64);
  h.otp.check_flip[flipped[1]] = uint8_t(1u << (rng() % 8));
  h.otp.data_flip[flipped[2]] = uint64_t(1) << 63;
  h.otp.data_flip[flipped[3]] = uint64_t(1) << (rng() % 64);
  // A left-over bit of the last word that the code corrects is no bad record
  h.otp.data_flip[flipped[4]] = uint64_t(1) << 40;

  OtpImage seen = build_image(spec.records, int(spec.records.size()));
  for (auto [address, mask] : h.otp.data_flip) seen.data[address] ^= mask;
  for (auto [address, mask] : h.otp.check_flip) {
    seen.check[address] = seen.check_bits(address) ^ mask;
  }
  OtpScan scan = scan_image(seen, spec.cfg);
  expect_eq(h, "model cause", scan.cause, 0);
  expect_eq(h, "model corrected words", uint64_t(scan.corrected_words), flipped.size());

  RunPrediction p = run_and_check(h, spec);
  expect_eq(h, "model result", p.result, kResultPass);
  uint32_t corrected = 0;
  for (uint32_t address : flipped) {
    corrected += uint32_t(h.otp.reads_of[address]);
    expect_eq(h, "reads of a flipped stream word", h.otp.reads_of[address], 1);
  }
  uint32_t status = h.read(kRegOtpStatus);
  expect_eq(h, "OTP_STATUS corrected count", status & 0xFFFF, corrected);
  expect_eq(h, "OTP_STATUS.HEADER_OK", (status >> 16) & 1, 1);
  return h.errors();
}

// Two flipped data bits, and an OTP read error, on word 6 of interval 0's
// stream
int test_err_stream_double_bit(const TestContext& t) {
  int errors = 0;
  for (bool read_error : {false, true}) {
    std::mt19937_64 rng(t.seed + read_error);
    RunSpec spec = topup_spec(t.seed, rng, kLongStream);
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    h.strict_timing = false;
    load_image(h, spec);
    const uint32_t bad = stream_word(spec, 0, 6);
    std::printf("--- %s on stream word 0x%04x\n", read_error ? "read error" : "two flipped bits",
                bad);
    if (read_error) {
      h.otp.read_error.insert(bad);
    } else {
      h.otp.data_flip[bad] = 0x0000200000010000ull;
      OtpImage seen = h.otp.image;
      seen.data[bad] ^= h.otp.data_flip[bad];
      seen.check[bad] = h.otp.image.check_bits(bad);
      expect_eq(h, "model cause", scan_image(seen, spec.cfg).cause, kCauseOtpUncorrectable);
    }
    h.power_on_reset();
    configure(h, spec);
    start(h);
    if (h.wait_for([&] { return h.rh_req(); }, 50000, "rh_req after the uncorrectable word")) {
      if (!h.otp.bad_response_cycle) h.error("the bad word was never answered");
      check_bound(h, "uncorrectable stream word to rh_req", h.otp.bad_response_cycle,
                  h.rh_req_rise_cycle, kHandoffBound);
      metric("bist_fault_to_rh_req_cycles",
             (long long)(h.rh_req_rise_cycle - h.otp.bad_response_cycle));
    }
    expect_stopped_run(h, StopExpect{kResultBistFault, kCauseOtpUncorrectable});
    if (h.errors()) std::printf("failing case: %s\n", read_error ? "read error" : "double bit");
    errors += h.errors();
  }
  return errors;
}

// A stream read that is never answered while a deterministic slot waits
// for it. WDOG_PROGRESS is below WDOG_OTP, so a progress watchdog that
// counted the outstanding read would log cause 7 first.
int test_err_stream_timeout(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = topup_spec(t.seed, rng, kLongStream);
  spec.wdog_otp = kWdogOtp;
  spec.wdog_progress = kWdogProgressMin;
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  load_image(h, spec);
  const uint32_t silent = stream_word(spec, 0, 6);
  h.otp.silent.insert(silent);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  if (!h.wait_for([&] { return h.otp.reads_of[silent] > 0; }, 20000, "read of the silent word"))
    return h.errors();
  uint64_t read_cycle = h.cycle();
  if (!h.wait_for([&] { return h.rh_req(); }, 2000, "rh_req after the OTP timeout"))
    return h.errors();
  long long cycles = (long long)(h.rh_req_rise_cycle - read_cycle);
  std::printf("silent stream word read at cycle %llu, rh_req %lld cycles later, after %llu shifts\n",
              (unsigned long long)read_cycle, cycles, (unsigned long long)h.shifts_this_run);
  if (cycles < (long long)kWdogOtp) h.error("OTP timeout before WDOG_OTP cycles");
  if (cycles > (long long)(kWdogOtp + kHandoffBound)) h.error("OTP timeout to rh_req over 256 cycles");
  StopExpect stop{kResultBistFault, kCauseOtpTimeout};
  stop.shifted = h.shifts_this_run > 0;
  expect_stopped_run(h, stop);
  return h.errors();
}

// Stream sites held at a value. The flop names and layouts follow the RTL,
// so this block is the one place to change when a unit is reorganised.
const char kTopScope[] = "top.uvl_top.";
const char kSeqPatterns[] = "u_seq.u_stream.patterns_q";  // committed D
const char kStoreStages[] = "u_store.stage_record_q";     // record_t per stage
const char kBufferEntries[] = "u_store.u_stream.entry_q";  // stream buffer
const char kInjectChannels[] = "u_decomp.decomp_channel_q";  // one bit per channel
const char kInjectValid[] = "u_decomp.decomp_valid_q";

// record_t, lowest field first: mask (512), seed (64), then the fields of
// record_head_t from topup (stream_len, stream_addr, channels, D) up to
// index in the top four bits
constexpr int kStageTopupD = kNumChains + 64 + 16 + 16 + 4;
constexpr int kStageIndexBits = 4;
// A buffer entry, lowest field first: interval (4), first, last, parity,
// then 64 data bits
constexpr int kEntryWidth = 4 + 3 + 64;
constexpr int kEntryParity = 6;
constexpr int kEntryData = 7;

struct HeldSite {
  std::string name;
  std::string path;  // below the top level
  int bit;           // within the flop
  bool value;
};

bool find_site(Harness& h, const HeldSite& site, std::string& path) {
  path = std::string(kTopScope) + site.path;
  int width = h.signal_width(path);
  if (width > site.bit) return true;
  h.error("test setup: " + path + " not found or narrower than bit " + std::to_string(site.bit));
  return false;
}

uint64_t field_of(const std::vector<uint32_t>& words, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    size_t word = size_t((lsb + bit) / 32);
    if (word < words.size()) value |= uint64_t(words[word] >> ((lsb + bit) % 32) & 1) << bit;
  }
  return value;
}

// Stage that holds the record of an interval, with the D it was given, or -1
int stage_of(Harness& h, int interval, int patterns) {
  std::vector<uint32_t> words;
  std::string path = std::string(kTopScope) + kStoreStages;
  int width = h.signal_width(path);
  if (width <= 0 || width % 2 || !h.read_signal(path, words)) return -1;
  int stage_width = width / 2;
  for (int stage = 0; stage < 2; ++stage) {
    int base = stage * stage_width;
    if (int(field_of(words, base + stage_width - kStageIndexBits, kStageIndexBits)) == interval &&
        int(field_of(words, base + kStageTopupD, 9)) == patterns)
      return stage;
  }
  return -1;
}

// The end of a run stopped by a held site: a BIST fault with one of the
// given causes, never a pass or a fail
Log expect_fault_end(Harness& h, uint32_t causes, int interval) {
  h.wait_run_end(100000);
  h.ticks(16);
  Log log = read_log(h);
  std::printf("RESULT 0x%02x CAUSE 0x%06x CLASS_LO 0x%08x after %llu shifts\n", log.result,
              log.cause, log.class_lo, (unsigned long long)h.shifts_this_run);
  expect_eq(h, "RESULT", result_code(log.result), kResultBistFault);
  if (!(log.cause & causes)) h.error("CAUSE " + hex(log.cause) + " has none of " + hex(causes));
  uint32_t code = class_code(log.class_lo, interval);
  if (code == uint32_t(kResultFail) || code == uint32_t(kResultPass))
    h.error("the interval of the held site was classed pass or fail");
  expect_eq(h, "rh_req rises", h.rh_req_rise_count, 1);
  if (!h.handoff_done) h.error("reset handoff did not complete");
  expect_idle_outputs(h);
  expect_error_pair(h, true);
  return log;
}

// D held after the record check, in the sequencer's committed copy or in
// the store's staged record. Intervals 0 and 2 have D = 2, with C = 8 (4
// words) and C = 2 (one word). Raising D runs the stream out, which the
// progress watchdog ends. Lowering it leaves words unused, which the
// guard's own count finds at the end of window D-1 (cause 23).
struct DCase {
  const char* name;
  bool store;    // the store's staged record, else the sequencer's copy
  int interval;  // whose D is held
  int bit;       // of D
  bool value;
};

constexpr int kHeldD = 2;

int run_d_stuck(const TestContext& t, const std::vector<DCase>& cases) {
  int errors = 0;
  for (size_t n = 0; n < cases.size(); ++n) {
    const DCase& target = cases[n];
    const bool raised = target.value;
    std::mt19937_64 rng(t.seed + n);
    RunSpec spec = topup_spec(t.seed, rng, {{kHeldD, 8}, {}, {kHeldD, 2}});
    spec.wdog_progress = kWdogProgressMin;
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    h.strict_timing = false;
    h.record_shift_windows = true;
    load_image(h, spec);
    std::printf("--- %s\n", target.name);
    h.power_on_reset();
    configure(h, spec);
    start(h);

    // After the record's check: the run's first shift for interval 0, and
    // word 12 of record 2 answered for interval 2
    const uint32_t word12 = record_address(target.interval) + kRecordWordTopup;
    bool ready = target.interval == 0
                     ? h.wait_for([&] { return h.shifts_this_run > 0; }, 20000, "first shift")
                     : h.wait_for([&] { return h.otp.reads_of[word12] > 0; }, 20000,
                                  "read of record 2's word 12");
    if (!ready) {
      errors += h.errors();
      continue;
    }
    h.ticks(h.otp.latency + 4);
    HeldSite site{target.name, kSeqPatterns, target.bit, target.value};
    if (target.store) {
      int stage = stage_of(h, target.interval, kHeldD);
      if (stage < 0) {
        h.error(std::string("test setup: no stage of ") + kStoreStages + " holds record " +
                std::to_string(target.interval) + " with D 2");
        errors += h.errors();
        continue;
      }
      int stage_width = h.signal_width(std::string(kTopScope) + kStoreStages) / 2;
      site.path = kStoreStages;
      site.bit = stage * stage_width + kStageTopupD + target.bit;
      std::printf("record %d in stage %d\n", target.interval, stage);
    }
    std::string path;
    if (!find_site(h, site, path)) {
      errors += h.errors();
      continue;
    }
    if (h.rh_req_rise_count) h.error("rh_req rose before the site was held");
    h.mark_upset();
    StallWatch stall(h, spec.wdog_progress);
    if (!h.hold_bit(path, site.bit, site.value)) h.error("could not hold " + path);
    std::printf("%s bit %d held at %d from cycle %llu\n", path.c_str(), site.bit, int(site.value),
                (unsigned long long)h.cycle());

    if (h.wait_for([&] { return h.rh_req(); }, 50000, "rh_req after the held D")) {
      // Latest detection that the specification allows: the progress
      // watchdog for a stream that runs out, the guard's check at the end
      // of window D-1 for words left unused
      const size_t window = size_t(target.interval * kPatterns + kHeldD - 1);
      uint64_t detection = h.rh_req_rise_cycle;
      if (raised && stall.deadline()) detection = std::min(detection, stall.deadline());
      if (!raised && h.shift_windows.size() > window)
        detection = std::min(detection, h.shift_windows[window].last_shift_cycle);
      std::printf("error pair turned at %llu, progress deadline %llu, rh_req at %llu\n",
                  (unsigned long long)stall.pair_rise(), (unsigned long long)stall.deadline(),
                  (unsigned long long)h.rh_req_rise_cycle);
      check_bound(h, "latest detection to rh_req", detection, h.rh_req_rise_cycle, kHandoffBound);
      if (stall.pair_rise())
        check_bound(h, "error pair to rh_req", stall.pair_rise(), h.rh_req_rise_cycle,
                    kHandoffBound);
      metric("bist_fault_to_rh_req_cycles", (long long)(h.rh_req_rise_cycle - detection));
    }
    expect_fault_end(h, kCauseProgressTimeout | kCauseStreamLength, target.interval);
    h.release_bits();
    if (h.errors()) std::printf("failing case: %s\n", target.name);
    errors += h.errors();
  }
  return errors;
}

int test_err_d_stuck_seq(const TestContext& t) {
  return run_d_stuck(t, {
                            {"sequencer D raised from 2 to 3", false, 0, 0, true},
                            {"sequencer D lowered from 2 to 0", false, 0, 1, false},
                        });
}

int test_err_d_stuck_store(const TestContext& t) {
  return run_d_stuck(t, {
                            {"store record 2 D raised from 2 to 3", true, kBadInterval, 0, true},
                            {"store record 2 D lowered from 2 to 0", true, kBadInterval, 1, false},
                        });
}

// A bit of the stream buffer or the injection register held from the run's
// first shift. Interval 0 has D = 4 and C = 8, so every channel injects and
// eight words pass the buffer, or C = 1 for an unused channel.
struct StuckCase {
  HeldSite site;
  int channels;
  uint32_t causes;  // 0 where the run may also pass
};

int run_stuck_sites(const TestContext& t, const std::vector<StuckCase>& cases) {
  int errors = 0;
  for (size_t n = 0; n < cases.size(); ++n) {
    const StuckCase& stuck = cases[n];
    std::mt19937_64 rng(t.seed + n);
    RunSpec spec = topup_spec(t.seed, rng, {{kPatterns, stuck.channels}, {}, {3, 2}});
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    h.strict_timing = false;
    load_image(h, spec);
    std::printf("--- %s: %s bit %d held at %d, C %d\n", stuck.site.name.c_str(),
                stuck.site.path.c_str(), stuck.site.bit, int(stuck.site.value), stuck.channels);
    std::string path;
    if (!find_site(h, stuck.site, path)) {
      errors += h.errors();
      continue;
    }
    h.power_on_reset();
    configure(h, spec);
    start(h);
    if (!h.wait_for([&] { return h.shifts_this_run > 0; }, 20000, "first shift")) {
      errors += h.errors();
      continue;
    }
    h.mark_upset();
    const uint64_t held = h.cycle();
    if (!h.hold_bit(path, stuck.site.bit, stuck.site.value)) h.error("could not hold " + path);
    if (h.wait_for([&] { return h.rh_req(); }, 50000, "rh_req after the held bit"))
      std::printf("bit held at %llu, rh_req at %llu\n", (unsigned long long)held,
                  (unsigned long long)h.rh_req_rise_cycle);
    if (stuck.causes) {
      expect_fault_end(h, stuck.causes, 0);
    } else {
      // A bit that no check sees must leave the injection alone: the run
      // then passes with the model's signatures, or ends as a BIST fault
      h.wait_run_end(100000);
      h.ticks(16);
      Log log = read_log(h);
      std::printf("RESULT 0x%02x CAUSE 0x%06x\n", log.result, log.cause);
      if (result_code(log.result) == uint32_t(kResultBistFault))
        expect_fault_end(h, ~0u, 0);
      else
        expect_prediction(h, log, predict(spec.cfg, spec.records, faulty(spec)));
    }
    h.release_bits();
    if (h.errors()) std::printf("failing case: %s\n", stuck.site.name.c_str());
    errors += h.errors();
  }
  return errors;
}

constexpr uint32_t kStreamCauses = kCauseStreamParity | kCauseStreamLength;

int entry_bit(int entry, int field) { return entry * kEntryWidth + field; }

int test_err_buffer_stuck(const TestContext& t) {
  return run_stuck_sites(
      t, {
             {{"buffer entry 0 data bit 5 at 1", kBufferEntries, entry_bit(0, kEntryData + 5), true},
              8,
              kStreamCauses},
             {{"buffer entry 1 data bit 40 at 0", kBufferEntries, entry_bit(1, kEntryData + 40),
               false},
              8,
              kStreamCauses},
             // With C = 2 the streams are two words long, so entry 2 can
             // hold a word of the next stream only, and bit 63 of its last
             // word is a left-over bit that is never injected. The run may
             // then pass with the model's signatures.
             {{"buffer entry 2 data bit 63 at 1 with C 2", kBufferEntries,
               entry_bit(2, kEntryData + 63), true},
              2,
              0},
             {{"buffer entry 3 parity at 1", kBufferEntries, entry_bit(3, kEntryParity), true},
              8,
              kStreamCauses},
         });
}

int test_err_inject_stuck(const TestContext& t) {
  return run_stuck_sites(t, {
                                {{"channel 0 at 1", kInjectChannels, 0, true}, 8, kStreamCauses},
                                {{"channel 3 at 0", kInjectChannels, 3, false}, 8, kStreamCauses},
                                {{"channel 7 at 1", kInjectChannels, 7, true}, 8, kStreamCauses},
                                {{"unused channel 5 at 1 with C 1", kInjectChannels, 5, true},
                                 1,
                                 0},
                                {{"valid at 1", kInjectValid, 0, true}, 8, kStreamCauses},
                            });
}

// Flushes: a run stopped in the middle of a stream, then a passing run from
// the same image

constexpr int kSlowWord = 6;
constexpr int kSlowLatency = 40;

enum class StopAt {
  kMidWord,          // interval 0, window 1, halfway through a word
  kReadOutstanding,  // a deterministic slot waits on a slow stream read
  kPrefetched,       // after record 2's stream was read, before interval 2
};

const char* stop_name(StopAt where) {
  switch (where) {
    case StopAt::kMidWord:
      return "in the middle of a word";
    case StopAt::kReadOutstanding:
      return "with a stream read outstanding";
    case StopAt::kPrefetched:
      return "after the next stream was prefetched";
  }
  return "";
}

// Interval 0 has D = 4, C = 8, so a word lasts 8 slots and its word 6 is
// read while window 1 shifts, when the buffer has room
bool reach(Harness& h, const RunSpec& spec, StopAt where) {
  switch (where) {
    case StopAt::kMidWord:
      return h.wait_for([&] { return h.shifts_this_run == uint64_t(kLength + 4); }, 20000,
                        "shift 4 of window 1");
    case StopAt::kReadOutstanding: {
      const uint32_t slow = stream_word(spec, 0, kSlowWord);
      return h.wait_for([&] { return h.otp.busy && h.otp.pending_addr == slow; }, 20000,
                        "the slow stream read") &&
             (h.ticks(5), true);
    }
    case StopAt::kPrefetched: {
      const uint32_t first = stream_word(spec, kBadInterval, 0);
      return h.wait_for([&] { return h.otp.reads_of[first] > 0; }, 20000,
                        "read of record 2's stream") &&
             (h.ticks(h.otp.latency + 2), true);
    }
  }
  return false;
}

RunSpec flush_spec(const TestContext& t, std::mt19937_64& rng) {
  return topup_spec(t.seed, rng, {{kPatterns, 8}, {}, {kPatterns, 4}});
}

// Starts the run of a flush case and brings it to the point of the stop
bool start_flush_case(Harness& h, const RunSpec& spec, StopAt where, const char* stop) {
  h.strict_timing = false;
  load_image(h, spec);
  if (where == StopAt::kReadOutstanding) h.otp.latency_of[stream_word(spec, 0, kSlowWord)] = kSlowLatency;
  std::printf("--- %s %s\n", stop, stop_name(where));
  h.power_on_reset();
  configure(h, spec);
  start(h);
  return reach(h, spec, where);
}

int test_abort_flush(const TestContext& t) {
  int errors = 0;
  for (StopAt where : {StopAt::kMidWord, StopAt::kReadOutstanding, StopAt::kPrefetched}) {
    std::mt19937_64 rng(t.seed + uint64_t(where));
    RunSpec spec = flush_spec(t, rng);
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    if (!start_flush_case(h, spec, where, "ABORT")) {
      errors += h.errors();
      continue;
    }
    std::printf("ABORT at cycle %llu after %llu shifts\n", (unsigned long long)h.cycle(),
                (unsigned long long)h.shifts_this_run);
    const uint64_t abort_cycle = h.cycle();
    if (h.apb(true, kRegCtrl, kCtrlAbort).slverr) h.error("ABORT refused");
    if (h.wait_for([&] { return h.rh_req(); }, 1000, "rh_req after ABORT"))
      check_bound(h, "ABORT to rh_req", abort_cycle, h.rh_req_rise_cycle, kHandoffBound);
    StopExpect stop;
    stop.cause = kCauseAbort;
    expect_stopped_run(h, stop);

    h.otp.latency_of.clear();
    if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
    RunPrediction p = run_and_check(h, spec, false);
    expect_eq(h, "model result", p.result, kResultPass);
    if (h.errors()) std::printf("failing case: ABORT %s\n", stop_name(where));
    errors += h.errors();
  }
  return errors;
}

int test_rst_n_flush(const TestContext& t) {
  int errors = 0;
  for (StopAt where : {StopAt::kMidWord, StopAt::kReadOutstanding, StopAt::kPrefetched}) {
    std::mt19937_64 rng(t.seed + uint64_t(where));
    RunSpec spec = flush_spec(t, rng);
    Harness h(t.argc, t.argv, t.seed, faulty(spec));
    if (!start_flush_case(h, spec, where, "rst_n")) {
      errors += h.errors();
      continue;
    }
    std::printf("rst_n at cycle %llu after %llu shifts\n", (unsigned long long)h.cycle(),
                (unsigned long long)h.shifts_this_run);
    h.set_rst_n(false);
    h.ticks(3);
    h.resetctl = ResetControllerModel{};
    h.set_rst_n(true);
    h.start_apb(false, kRegResult, 0);
    h.wait_for([&] { return h.apb_done(); }, 20, "APB read right after rst_n");
    expect_eq(h, "RESULT after rst_n", h.apb_last().rdata, 0);
    expect_eq(h, "STREAM_STATUS after rst_n", h.read(kRegStreamStatus), 0);

    h.otp.latency_of.clear();
    RunPrediction p = run_and_check(h, spec, false);
    expect_eq(h, "model result", p.result, kResultPass);
    if (h.errors()) std::printf("failing case: rst_n %s\n", stop_name(where));
    errors += h.errors();
  }
  return errors;
}

// A stream that ends at the top of the OTP (STREAM_ADDR + STREAM_LEN =
// 0x1_0000) is legal and passes
int test_stream_at_top(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = topup_spec(t.seed, rng, {{2, 8}, {}, {kPatterns, 8}});
  IntervalRecord& record = spec.records[kBadInterval];
  record.stream_addr = 0x10000 - uint32_t(record.stream.size());
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.strict_timing = false;
  RunPrediction p = run_and_check(h, spec);
  expect_eq(h, "model result", p.result, kResultPass);
  expect_eq(h, "word 12 of record 2", h.otp.image.word(record_address(kBadInterval) + kRecordWordTopup),
            topup_word(kPatterns, 8, 0xFFF8, 8));
  expect_eq(h, "reads of the word at 0xFFFF", h.otp.reads_of[0xFFFF], 1);
  return h.errors();
}

const bool registered = register_tests({
    {"topup_err_d_above_p", test_err_d_above_p},
    {"topup_err_d0_bits", test_err_d0_bits},
    {"topup_err_channels", test_err_channels},
    {"topup_err_stream_wrap", test_err_stream_wrap},
    {"topup_stream_at_top", test_stream_at_top},
    {"topup_err_len_zero", test_err_len_zero},
    {"topup_err_low_toggle", test_err_low_toggle},
    {"topup_err_reserved", test_err_reserved},
    {"topup_err_len_short", test_err_len_short},
    {"topup_err_len_long", test_err_len_long},
    {"topup_err_leftover", test_err_leftover},
    {"topup_stream_single_bit", test_stream_single_bit},
    {"topup_err_stream_double_bit", test_err_stream_double_bit},
    {"topup_err_stream_timeout", test_err_stream_timeout},
    {"topup_err_d_stuck_seq", test_err_d_stuck_seq},
    {"topup_err_d_stuck_store", test_err_d_stuck_store},
    {"topup_err_buffer_stuck", test_err_buffer_stuck},
    {"topup_err_inject_stuck", test_err_inject_stuck},
    {"topup_abort_flush", test_abort_flush},
    {"topup_rst_n_flush", test_rst_n_flush},
});

}  // namespace

}  // namespace uvl
