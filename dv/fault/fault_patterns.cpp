// Pattern dumper for the fault-coverage flow
//   fault_patterns schedule PULSES_A PULSES_B B_FIRST STAGGER K
//       prints the capture window as "offset pulse_a pulse_b" lines
//   fault_patterns loads RECORDS PATTERNS SHIFT_LEN K OUT
//       builds the OTP image from RECORDS, reads every record back from it and
//       writes the chain loads to OUT
//
// RECORDS has one interval per line: index, pulses A and B (1 to 4), B first,
// stagger, low-toggle share, then the seed and the eight mask words in hex, and
// optionally the test-point word in hex (0 if absent).
// OUT holds, for each interval, pattern and shift k = 0 .. SHIFT_LEN-1, the
// eight 64-bit words of chain_si (word g is chains 64g+63 .. 64g) as
// little-endian words. The bit of shift k ends in the flop at distance
// SHIFT_LEN-1-k from the scan input, so shift 0 ends in the last flop.
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

#include "uvl_model.h"

namespace {

int usage() {
  std::fprintf(stderr,
               "usage: fault_patterns schedule PULSES_A PULSES_B B_FIRST STAGGER K\n"
               "       fault_patterns loads RECORDS PATTERNS SHIFT_LEN K OUT\n");
  return 2;
}

void print_schedule(const uvl::CaptureCfg& cap, int k) {
  for (const auto& pulse : uvl::capture_schedule(cap, k))
    std::printf("%d %d %d\n", pulse.offset, pulse.pulse_a ? 1 : 0, pulse.pulse_b ? 1 : 0);
}

// Record word 11 holds the test-point word. It is written into the image and
// read back here, beside the model's record fields.
constexpr uint32_t kTestPointWord = 11;
constexpr uint64_t kTestPointMask = 0xFFFF;

bool read_records(const char* path, std::vector<uvl::IntervalRecord>& records,
                  std::vector<uint64_t>& tp_words) {
  std::ifstream file(path);
  if (!file) return false;
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    uvl::IntervalRecord record;
    int b_first = 0;
    std::string seed;
    fields >> record.index >> record.cap.pulses_a >> record.cap.pulses_b >> b_first >> record.cap.stagger >>
        record.low_toggle >> seed;
    record.cap.b_first = b_first != 0;
    record.seed = std::strtoull(seed.c_str(), nullptr, 16);
    for (int n = 0; n < uvl::kChainGroups; n++) {
      std::string word;
      fields >> word;
      record.mask[n] = std::strtoull(word.c_str(), nullptr, 16);
    }
    if (!fields) return false;
    std::string tp_word;
    fields >> tp_word;
    tp_words.push_back(tp_word.empty() ? 0 : std::strtoull(tp_word.c_str(), nullptr, 16));
    records.push_back(record);
  }
  return !records.empty();
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) return usage();

  if (std::strcmp(argv[1], "schedule") == 0) {
    if (argc != 7) return usage();
    uvl::CaptureCfg cap;
    cap.pulses_a = std::atoi(argv[2]);
    cap.pulses_b = std::atoi(argv[3]);
    cap.b_first = std::atoi(argv[4]) != 0;
    cap.stagger = std::atoi(argv[5]);
    print_schedule(cap, std::atoi(argv[6]));
    return 0;
  }

  if (std::strcmp(argv[1], "loads") != 0 || argc != 7) return usage();

  std::vector<uvl::IntervalRecord> written;
  std::vector<uint64_t> tp_words;
  if (!read_records(argv[2], written, tp_words)) {
    std::fprintf(stderr, "fault_patterns: cannot read records from %s\n", argv[2]);
    return 1;
  }
  const long patterns = std::strtol(argv[3], nullptr, 10);
  const int shift_len = std::atoi(argv[4]);
  const int k = std::atoi(argv[5]);

  // The run takes seeds, capture settings and masks from the image
  uvl::OtpImage image = uvl::build_image(written, static_cast<int>(written.size()));
  for (size_t interval = 0; interval < written.size(); interval++) {
    const uint32_t base = uvl::kRecordBase + uvl::kRecordStride * static_cast<uint32_t>(interval);
    image.put(base + kTestPointWord, tp_words[interval] & kTestPointMask);
  }
  std::FILE* out = std::fopen(argv[6], "wb");
  if (!out) {
    std::fprintf(stderr, "fault_patterns: cannot write %s\n", argv[6]);
    return 1;
  }

  for (size_t interval = 0; interval < written.size(); interval++) {
    std::array<uint64_t, uvl::kRecordWords> words{};
    const uint32_t base = uvl::kRecordBase + uvl::kRecordStride * static_cast<uint32_t>(interval);
    for (int n = 0; n < uvl::kRecordWords; n++) words[n] = image.word(base + static_cast<uint32_t>(n));
    const uvl::IntervalRecord record = uvl::record_from_words(words);
    const uint64_t tp_word = image.word(base + kTestPointWord) & kTestPointMask;

    std::printf("interval %d seed %016" PRIx64 " pulses_a %d pulses_b %d b_first %d stagger %d low_toggle %d tp %04" PRIx64
                " mask",
                record.index, record.seed, record.cap.pulses_a, record.cap.pulses_b, record.cap.b_first ? 1 : 0,
                record.cap.stagger, record.low_toggle, tp_word);
    for (int n = 0; n < uvl::kChainGroups; n++) std::printf(" %016" PRIx64, record.mask[n]);
    std::printf("\n");
    print_schedule(record.cap, k);

    // Pattern n takes ring states n*L .. n*L+L-1 after the seed
    uint64_t ring = record.seed;
    for (long pattern = 0; pattern < patterns; pattern++) {
      for (int shift = 0; shift < shift_len; shift++) {
        const uvl::Bits512 chain_si = uvl::phase_shift(ring);
        std::fwrite(chain_si.data(), sizeof(uint64_t), chain_si.size(), out);
        ring = uvl::ring_step(ring);
      }
    }
  }

  return std::fclose(out) == 0 ? 0 : 1;
}
