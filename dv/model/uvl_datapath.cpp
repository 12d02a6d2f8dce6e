// Datapath primitives, SECDED and the OTP image
#include "uvl_model.h"
#include "uvl_tables.h"

#include <algorithm>
#include <cstddef>
#include <set>
#include <stdexcept>

namespace uvl {

namespace {

constexpr uint64_t kRingFeedback = 0xB000000000000001ull;
constexpr uint64_t kMisrFeedback = 0x000000000000001Bull;

int parity64(uint64_t value) { return __builtin_parityll(value); }

// Bit c is the parity of ring bits 8c and 8c + 4
uint8_t injection_parities(uint64_t bits) {
  uint8_t parities = 0;
  for (int channel = 0; channel < 8; channel++) {
    parities |= static_cast<uint8_t>((((bits >> (8 * channel)) ^ (bits >> (8 * channel + 4))) & 1u) << channel);
  }
  return parities;
}

std::array<int, 64> make_data_positions() {
  std::array<int, 64> positions{};
  int bit = 0;
  for (int position = 1; position <= 71; position++) {
    if ((position & (position - 1)) == 0) continue;
    positions[bit++] = position;
  }
  return positions;
}

const std::array<int, 64>& data_positions() {
  static const std::array<int, 64> positions = make_data_positions();
  return positions;
}

uint8_t hamming_bits(uint64_t data) {
  uint8_t bits = 0;
  for (int i = 0; i < 64; i++) {
    if ((data >> i) & 1u) bits ^= static_cast<uint8_t>(data_positions()[i] & 0x7F);
  }
  return bits;
}

template <typename Word>
using ByteTables = std::array<std::array<Word, 256>, 8>;

int round_up(int value, int multiple) { return (value + multiple - 1) / multiple * multiple; }

}  // namespace

// SECDED

int secded_data_position(int bit) { return data_positions()[bit]; }

uint8_t secded_encode(uint64_t data) {
  const uint8_t low = hamming_bits(data);
  const int overall = parity64(data) ^ __builtin_parity(low);
  return static_cast<uint8_t>(low | (overall << 7));
}

DecodeResult secded_decode(uint64_t data, uint8_t check) {
  DecodeResult result{data, false, false};
  const int syndrome = (hamming_bits(data) ^ check) & 0x7F;
  const int overall = parity64(data) ^ __builtin_parity(check);

  if (syndrome == 0 && overall == 0) return result;

  if (overall == 0) {
    result.uncorrectable = true;
    return result;
  }

  if (syndrome > 71) {
    result.uncorrectable = true;
    return result;
  }

  result.corrected = true;
  if (syndrome != 0 && (syndrome & (syndrome - 1)) != 0) {
    for (int i = 0; i < 64; i++) {
      if (data_positions()[i] == syndrome) result.data ^= uint64_t{1} << i;
    }
  }
  return result;
}

// Ring generator and phase shifter

uint64_t ring_step(uint64_t ring) { return (ring << 1) ^ ((ring >> 63) ? kRingFeedback : 0); }

std::array<int, 3> phase_shifter_taps(int chain) {
  const auto& taps = uvl_tables::kPhaseShifterTaps[chain];
  return {taps[0], taps[1], taps[2]};
}

bool phase_shifter_bit(uint64_t ring, int chain) {
  const auto taps = phase_shifter_taps(chain);
  return ((ring >> taps[0]) ^ (ring >> taps[1]) ^ (ring >> taps[2])) & 1u;
}

// Chain inputs driven by each value of one ring byte, XORed over the 8 bytes
Bits512 phase_shift(uint64_t ring) {
  static const ByteTables<Bits512> tables = [] {
    ByteTables<Bits512> built{};
    for (int chain = 0; chain < kNumChains; chain++) {
      for (int tap : phase_shifter_taps(chain)) {
        for (int value = 0; value < 256; value++) {
          if ((value >> (tap % 8)) & 1) built[tap / 8][value][chain / 64] ^= uint64_t{1} << (chain % 64);
        }
      }
    }
    return built;
  }();
  Bits512 bits{};
  for (int byte = 0; byte < 8; byte++) {
    const Bits512& part = tables[byte][(ring >> (8 * byte)) & 0xFF];
    for (int word = 0; word < kChainWords; word++) bits[word] ^= part[word];
  }
  return bits;
}

// Channel c enters ring bits 8c and 8c + 4
uint64_t injection_bits(uint8_t channels) {
  uint64_t bits = 0;
  for (int channel = 0; channel < 8; channel++) {
    if ((channels >> channel) & 1u) bits |= (uint64_t{1} << (8 * channel)) | (uint64_t{1} << (8 * channel + 4));
  }
  return bits;
}

// Compactor and MISR

std::array<int, 3> compactor_column(int chain) {
  const auto& rows = uvl_tables::kCompactorTaps[chain];
  return {rows[0], rows[1], rows[2]};
}

// MISR inputs driven by each value of one response byte, XORed over the 64
// bytes
uint64_t compact(const Bits512& masked_response) {
  static const std::array<std::array<uint64_t, 256>, kNumChains / 8> tables = [] {
    std::array<std::array<uint64_t, 256>, kNumChains / 8> built{};
    for (int chain = 0; chain < kNumChains; chain++) {
      uint64_t column = 0;
      for (int row : compactor_column(chain)) column ^= uint64_t{1} << row;
      for (int value = 0; value < 256; value++) {
        if ((value >> (chain % 8)) & 1) built[chain / 8][value] ^= column;
      }
    }
    return built;
  }();
  uint64_t compacted = 0;
  for (int byte = 0; byte < kNumChains / 8; byte++) {
    compacted ^= tables[byte][(masked_response[byte / 8] >> (8 * (byte % 8))) & 0xFF];
  }
  return compacted;
}

uint8_t tester_outputs(uint64_t compacted) {
  uint8_t outputs = 0;
  for (int i = 0; i < 64; i++) {
    if ((compacted >> i) & 1u) outputs ^= static_cast<uint8_t>(1u << (i % 8));
  }
  return outputs;
}

uint64_t misr_step(uint64_t misr, uint64_t compacted) {
  return (misr << 1) ^ ((misr >> 63) ? kMisrFeedback : 0) ^ compacted;
}

// Table separation

// A chain's phase-shifter output is the parity of the ring and its tap mask.
// One ring step ahead, the same output is the parity of the ring before the
// step and this mask.
uint64_t functional_back(uint64_t taps) {
  return (taps >> 1) | (uint64_t(parity64(taps & kRingFeedback)) << 63);
}

std::vector<ChainRelation> phase_shifter_repeats(int steps, bool streams_free) {
  std::map<uint64_t, int> chain_of_taps;
  std::vector<uint64_t> taps_of(kNumChains, 0);
  for (int chain = 0; chain < kNumChains; chain++) {
    for (int tap : phase_shifter_taps(chain)) taps_of[chain] |= uint64_t{1} << tap;
    chain_of_taps[taps_of[chain]] = chain;
  }

  std::vector<ChainRelation> repeats;
  for (int chain = 0; chain < kNumChains; chain++) {
    uint64_t functional = taps_of[chain];
    for (int distance = 1; distance < steps; distance++) {
      // An injection reaches the output unless the mask holds both or neither
      // bit of every channel
      if (streams_free && injection_parities(functional) != 0) break;
      functional = functional_back(functional);
      const auto found = chain_of_taps.find(functional);
      if (found != chain_of_taps.end()) repeats.push_back({found->second, chain, distance});
    }
  }
  return repeats;
}

std::vector<ChainRelation> compactor_cancellations(int shifts) {
  std::map<uint64_t, int> chain_of_column;
  std::vector<uint64_t> column_of(kNumChains, 0);
  for (int chain = 0; chain < kNumChains; chain++) {
    for (int row : compactor_column(chain)) column_of[chain] |= uint64_t{1} << row;
    chain_of_column[column_of[chain]] = chain;
  }

  std::vector<ChainRelation> cancellations;
  for (int chain = 0; chain < kNumChains; chain++) {
    uint64_t shifted = column_of[chain];
    for (int distance = 1; distance < shifts; distance++) {
      shifted = misr_step(shifted, 0);
      const auto found = chain_of_column.find(shifted);
      if (found != chain_of_column.end()) cancellations.push_back({chain, found->second, distance});
    }
  }
  return cancellations;
}

// Capture window

std::vector<CapturePulse> capture_schedule(const CaptureCfg& cap, int k) {
  int start = k + 1;
  if (cap.b_first) start = round_up(start, 2);

  std::map<int, CapturePulse> edges;
  auto add = [&edges](int offset, bool domain_b) {
    auto& pulse = edges.emplace(offset, CapturePulse{offset, false, false}).first->second;
    if (domain_b)
      pulse.pulse_b = true;
    else
      pulse.pulse_a = true;
  };

  if (!cap.b_first) {
    for (int n = 0; n < cap.pulses_a; n++) add(start + n, false);
    const int b_start = round_up(start + cap.stagger, 2);
    for (int n = 0; n < cap.pulses_b; n++) add(b_start + 2 * n, true);
  } else {
    for (int n = 0; n < cap.pulses_b; n++) add(start + 2 * n, true);
    for (int n = 0; n < cap.pulses_a; n++) add(start + cap.stagger + n, false);
  }

  std::vector<CapturePulse> schedule;
  for (const auto& entry : edges) schedule.push_back(entry.second);
  return schedule;
}

int capture_distance(const CaptureCfg& cap, int mode, int k) {
  const auto schedule = capture_schedule(cap, k);
  const int last = schedule.back().offset;
  return round_up(last + k + 1, mode == 0 ? 2 : 4);
}

int capture_overhead(const CaptureCfg& cap, int mode, int k) { return capture_distance(cap, mode, k) - 4; }

// OTP image

uint64_t OtpImage::word(uint32_t a) const {
  const auto found = data.find(a);
  return found == data.end() ? 0 : found->second;
}

uint8_t OtpImage::check_bits(uint32_t a) const {
  const auto found = check.find(a);
  return found == check.end() ? secded_encode(word(a)) : found->second;
}

void OtpImage::put(uint32_t a, uint64_t value) {
  data[a] = value;
  check[a] = secded_encode(value);
}

uint64_t header_word(int record_count, uint32_t version) {
  return (uint64_t{kHeaderMagic} << 32) | (static_cast<uint64_t>(version & 0xFF) << 24) |
         (static_cast<uint64_t>(record_count & 0x1F) << 16);
}

uint32_t image_version(const std::vector<IntervalRecord>& records) {
  for (const IntervalRecord& record : records) {
    if (record_word12(record) != 0) return kHeaderVersionTopup;
  }
  return kHeaderVersion;
}

uint64_t record_word0(const IntervalRecord& record) {
  uint64_t word = static_cast<uint64_t>(record.index & 0xF);
  word |= static_cast<uint64_t>((record.cap.pulses_a - 1) & 0x3) << 8;
  word |= static_cast<uint64_t>((record.cap.pulses_b - 1) & 0x3) << 10;
  word |= static_cast<uint64_t>(record.cap.b_first ? 1 : 0) << 12;
  word |= static_cast<uint64_t>(record.cap.stagger & 0x7) << 13;
  word |= static_cast<uint64_t>(record.low_toggle & 0x7) << 16;
  word |= static_cast<uint64_t>(override_entries(record) & 0xFF) << 24;
  word |= static_cast<uint64_t>(record.override_addr & 0xFFFF) << 32;
  word |= static_cast<uint64_t>(record.diag_addr & 0xFFFF) << 48;
  return word;
}

IntervalRecord record_from_words(const std::array<uint64_t, kRecordWords>& words) {
  IntervalRecord record;
  const uint64_t word = words[0];
  record.index = static_cast<int>(word & 0xF);
  record.cap.pulses_a = static_cast<int>((word >> 8) & 0x3) + 1;
  record.cap.pulses_b = static_cast<int>((word >> 10) & 0x3) + 1;
  record.cap.b_first = (word >> 12) & 1u;
  record.cap.stagger = static_cast<int>((word >> 13) & 0x7);
  record.low_toggle = static_cast<int>((word >> 16) & 0x7);
  record.override_count = static_cast<int>((word >> 24) & 0xFF);
  record.override_addr = static_cast<uint32_t>((word >> 32) & 0xFFFF);
  record.diag_addr = static_cast<uint32_t>((word >> 48) & 0xFFFF);
  record.seed = words[1];
  record.signature = words[2];
  for (int n = 0; n < kChainGroups; n++) record.mask[n] = words[3 + n];
  record.tp_word = static_cast<uint16_t>(words[kRecordWordTp] & 0xFFFF);
  return record;
}

OtpImage build_image(const std::vector<IntervalRecord>& records, int record_count, uint32_t version) {
  OtpImage image;
  if (version == 0) version = image_version(records);
  image.put(0x0000, header_word(record_count, version));
  for (size_t i = 0; i < records.size(); i++) {
    const IntervalRecord& record = records[i];
    const uint32_t base = kRecordBase + kRecordStride * static_cast<uint32_t>(i);
    image.put(base + 0, record_word0(record));
    image.put(base + 1, record.seed);
    image.put(base + 2, record.signature);
    for (int n = 0; n < kChainGroups; n++) image.put(base + 3 + n, record.mask[n]);
    image.put(base + kRecordWordTp, record.tp_word);

    for (size_t e = 0; e < record.overrides.size(); e++) {
      const uint32_t address = record.override_addr + 2 * static_cast<uint32_t>(e);
      image.put(address, override_word0(record.overrides[e]));
      image.put(address + 1, record.overrides[e].mask);
    }
    for (size_t p = 0; p < record.diag_table.size(); p++) {
      image.put(record.diag_addr + static_cast<uint32_t>(p), record.diag_table[p]);
    }
    if (version != kHeaderVersionTopup) continue;
    image.put(base + kRecordWordTopup, record_word12(record));
    for (size_t n = 0; n < record.stream.size(); n++) {
      image.put(record.stream_addr + static_cast<uint32_t>(n), record.stream[n]);
    }
  }
  return image;
}

void place_tables(std::vector<IntervalRecord>& records, uint32_t base) {
  uint32_t address = base;
  for (IntervalRecord& record : records) {
    record.override_count = static_cast<int>(record.overrides.size());
    record.override_addr = record.overrides.empty() ? 0 : address;
    address += 2 * static_cast<uint32_t>(record.overrides.size());
    record.diag_addr = record.diag_table.empty() ? 0 : address;
    address += static_cast<uint32_t>(record.diag_table.size());
  }
  for (IntervalRecord& record : records) {
    if (record.stream.empty()) continue;
    record.stream_addr = address;
    address += static_cast<uint32_t>(record.stream.size());
  }
  if (address > 0x10000) throw std::invalid_argument("place_tables: tables run past the OTP");
}

// Top-up word

int stream_length(const IntervalRecord& record) {
  return record.stream_len < 0 ? static_cast<int>(record.stream.size()) : record.stream_len;
}

uint64_t record_word12(const IntervalRecord& record) {
  uint64_t word = 0;
  if (record.topup_patterns != 0) {
    word |= static_cast<uint64_t>(record.topup_patterns & 0x1FF);
    word |= static_cast<uint64_t>(record.topup_channels & 0xF) << 16;
    word |= static_cast<uint64_t>(record.stream_addr & 0xFFFF) << 32;
    word |= static_cast<uint64_t>(stream_length(record) & 0xFFFF) << 48;
  }
  return word | record.topup_stray;
}

void record_topup_from_word(IntervalRecord& record, uint64_t word12) {
  record.topup_patterns = static_cast<int>(word12 & 0x1FF);
  record.topup_channels = static_cast<int>((word12 >> 16) & 0xF);
  record.stream_addr = static_cast<uint32_t>((word12 >> 32) & 0xFFFF);
  record.stream_len = static_cast<int>((word12 >> 48) & 0xFFFF);
  record.topup_stray = word12 & ~uint64_t{0xFFFFFFFF000F01FFull};
}

int stream_words_needed(int patterns, int shift_len, int channels) {
  return (patterns * shift_len * channels + 63) / 64;
}

uint64_t stream_leftover_mask(int patterns, int shift_len, int channels) {
  const int used = patterns * shift_len * channels % 64;
  return used == 0 ? 0 : ~uint64_t{0} << used;
}

uint64_t stream_leftover_bits(const IntervalRecord& record, int shift_len) {
  const int length = stream_length(record);
  if (length <= 0) return 0;
  const uint64_t last = static_cast<size_t>(length - 1) < record.stream.size() ? record.stream[static_cast<size_t>(length - 1)] : 0;
  return last & stream_leftover_mask(record.topup_patterns, shift_len, record.topup_channels);
}

uint32_t topup_word_cause(uint64_t word12, int low_toggle, const RunConfig& cfg) {
  const int patterns = static_cast<int>(word12 & 0x1FF);
  const int channels = static_cast<int>((word12 >> 16) & 0xF);
  const uint64_t address = (word12 >> 32) & 0xFFFF;
  const uint64_t length = (word12 >> 48) & 0xFFFF;
  if (word12 & ~uint64_t{0xFFFFFFFF000F01FFull}) return kCauseBadRecordField;
  if (patterns == 0) return word12 == 0 ? 0u : static_cast<uint32_t>(kCauseBadRecordField);
  if (patterns > cfg.pattern_last + 1) return kCauseBadRecordField;
  if (channels != 1 && channels != 2 && channels != 4 && channels != 8) return kCauseBadRecordField;
  if (address + length > 0x10000) return kCauseBadRecordField;
  const uint64_t bits = static_cast<uint64_t>(patterns) * static_cast<uint64_t>(cfg.shift_len) *
                        static_cast<uint64_t>(channels);
  if (length == 0 || 64 * (length - 1) >= bits || bits > 64 * length) return kCauseBadRecordField;
  if (low_toggle != 0) return kCauseBadRecordField;
  return 0;
}

uint8_t stream_slot_bits(const IntervalRecord& record, int slot) {
  const int channels = record.topup_channels;
  uint8_t bits = 0;
  for (int c = 0; c < channels; c++) {
    const size_t bit = static_cast<size_t>(slot) * static_cast<size_t>(channels) + static_cast<size_t>(c);
    const uint64_t word = bit / 64 < record.stream.size() ? record.stream[bit / 64] : 0;
    if ((word >> (bit % 64)) & 1u) bits |= static_cast<uint8_t>(1u << c);
  }
  return bits;
}

// GF(2) elimination

namespace {

bool row_bit(const std::vector<uint64_t>& row, int n) { return (row[static_cast<size_t>(n) / 64] >> (n % 64)) & 1u; }

void row_xor(std::vector<uint64_t>& into, const std::vector<uint64_t>& from) {
  for (size_t n = 0; n < into.size(); n++) into[n] ^= from[n];
}

}  // namespace

bool solve_gf2(std::vector<GfEquation> equations, int variables, std::mt19937_64& fill, std::vector<bool>& solution) {
  std::vector<int> pivot_of_row;
  size_t rank = 0;
  for (int column = 0; column < variables && rank < equations.size(); column++) {
    size_t found = rank;
    while (found < equations.size() && !row_bit(equations[found].coefficients, column)) found++;
    if (found == equations.size()) continue;
    std::swap(equations[rank], equations[found]);
    for (size_t n = 0; n < equations.size(); n++) {
      if (n != rank && row_bit(equations[n].coefficients, column)) {
        row_xor(equations[n].coefficients, equations[rank].coefficients);
        equations[n].value = equations[n].value != equations[rank].value;
      }
    }
    pivot_of_row.push_back(column);
    rank++;
  }
  for (size_t n = rank; n < equations.size(); n++) {
    if (equations[n].value) return false;
  }

  solution.assign(static_cast<size_t>(variables), false);
  std::vector<bool> pivot(static_cast<size_t>(variables), false);
  for (int column : pivot_of_row) pivot[static_cast<size_t>(column)] = true;
  for (int n = 0; n < variables; n++) {
    if (!pivot[static_cast<size_t>(n)]) solution[static_cast<size_t>(n)] = fill() & 1u;
  }
  // Reduced form: each pivot row holds its pivot and free variables only
  for (size_t r = 0; r < rank; r++) {
    bool value = equations[r].value;
    for (int n = 0; n < variables; n++) {
      if (n != pivot_of_row[r] && row_bit(equations[r].coefficients, n) && solution[static_cast<size_t>(n)]) value = !value;
    }
    solution[static_cast<size_t>(pivot_of_row[r])] = value;
  }
  return true;
}

// Override tables

uint64_t override_word0(const OverrideEntry& entry) {
  return static_cast<uint64_t>(entry.pattern & 0xFF) | (static_cast<uint64_t>(entry.group & 0x7) << 8) | entry.stray;
}

namespace {

OverrideEntry entry_read(const IntervalRecord& record, int e) {
  return static_cast<size_t>(e) < record.overrides.size() ? record.overrides[static_cast<size_t>(e)] : OverrideEntry{};
}

}  // namespace

int override_entries(const IntervalRecord& record) {
  return record.override_count < 0 ? static_cast<int>(record.overrides.size()) : record.override_count;
}

int bad_override_entry(const IntervalRecord& record, int pattern_last) {
  std::set<int> groups;
  int previous = -1;
  for (int e = 0; e < override_entries(record); e++) {
    const uint64_t word0 = override_word0(entry_read(record, e));
    const int pattern = static_cast<int>(word0 & 0xFF);
    const int group = static_cast<int>((word0 >> 8) & 0x7);
    if ((word0 >> 11) != 0 || pattern > pattern_last || pattern < previous) return e;
    if (pattern != previous) groups.clear();
    if (!groups.insert(group).second) return e;
    previous = pattern;
  }
  return -1;
}

std::vector<OverrideEntry> random_override_table(int count, int pattern_last, std::mt19937_64& rng) {
  const int slots = 8 * (pattern_last + 1);
  count = std::min(count, std::min(slots, 255));
  std::set<int> chosen;
  while (static_cast<int>(chosen.size()) < count) chosen.insert(static_cast<int>(rng() % static_cast<uint64_t>(slots)));
  std::vector<OverrideEntry> table;
  for (int slot : chosen) table.push_back(OverrideEntry{slot / 8, slot % 8, rng(), 0});

  // Groups of one pattern in random order, patterns sorted
  for (size_t first = 0; first < table.size();) {
    size_t last = first;
    while (last < table.size() && table[last].pattern == table[first].pattern) last++;
    std::shuffle(table.begin() + static_cast<std::ptrdiff_t>(first), table.begin() + static_cast<std::ptrdiff_t>(last),
                 rng);
    first = last;
  }
  return table;
}

void break_override_table(IntervalRecord& record, TableFault fault, int pattern_last, std::mt19937_64& rng) {
  std::vector<OverrideEntry>& table = record.overrides;
  if (table.size() < 2) table = random_override_table(2, pattern_last, rng);
  if (table.size() < 2 && fault != TableFault::kPatternBeyondLast && fault != TableFault::kStrayBits)
    throw std::invalid_argument("break_override_table: two entries needed");
  const size_t e = 1 + static_cast<size_t>(rng() % (table.size() - 1));

  switch (fault) {
    case TableFault::kUnsorted:
      if (pattern_last < 1) throw std::invalid_argument("break_override_table: one pattern cannot be unsorted");
      if (table[e - 1].pattern == 0) {
        table[e - 1].pattern = 1;
        table[e].pattern = 0;
      } else {
        table[e].pattern = table[e - 1].pattern - 1;
      }
      break;
    case TableFault::kDuplicateGroup:
      table[e].pattern = table[e - 1].pattern;
      table[e].group = table[e - 1].group;
      break;
    case TableFault::kPatternBeyondLast:
      if (pattern_last >= 255) throw std::invalid_argument("break_override_table: no pattern beyond 255");
      table.back().pattern = pattern_last + 1 + static_cast<int>(rng() % static_cast<uint64_t>(255 - pattern_last));
      break;
    case TableFault::kStrayBits:
      table[e].stray = uint64_t{1} << (11 + rng() % 53);
      break;
  }
  record.override_count = static_cast<int>(table.size());
}

Bits512 unload_mask(const IntervalRecord& record, int pattern) {
  Bits512 mask = record.mask;
  for (int e = 0; e < override_entries(record); e++) {
    const OverrideEntry entry = entry_read(record, e);
    if (entry.pattern == pattern) mask[entry.group & 0x7] = entry.mask;
  }
  return mask;
}

// Low-toggle selector, x^8 + x^4 + x^3 + x^2 + 1

uint8_t toggle_selector_step(uint8_t selector) {
  return static_cast<uint8_t>((selector << 1) ^ ((selector & 0x80) ? 0x1D : 0));
}

uint8_t toggle_selector(int interval, int pattern) {
  uint8_t selector = static_cast<uint8_t>(0x80 | (interval & 0xF));
  for (int p = 0; p < pattern; p++) selector = toggle_selector_step(selector);
  return selector;
}

uint8_t held_groups(int interval, int pattern, int low_toggle) {
  const int first = toggle_selector(interval, pattern) & 0x7;
  uint8_t groups = 0;
  for (int k = 0; k < low_toggle; k++) groups |= static_cast<uint8_t>(1u << ((first + k) % 8));
  return groups;
}

}  // namespace uvl
