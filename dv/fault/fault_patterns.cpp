// Pattern dumper for the fault-coverage flow
//   fault_patterns schedule PULSES_A PULSES_B B_FIRST STAGGER K
//       prints the capture window as "offset pulse_a pulse_b" lines
//   fault_patterns loads RECORDS PATTERNS SHIFT_LEN K OUT
//       builds the OTP image from RECORDS, reads every record back from it and
//       writes the chain loads to OUT
//   fault_patterns encode CUBES PATTERNS SHIFT_LEN FILL_SEED OUT
//       solves SEED, C and the stream of a top-up interval whose pattern p is
//       line p of CUBES, and writes them to OUT
//
// RECORDS has one interval per line: index, pulses A and B (1 to 4), B first,
// stagger, low-toggle share, then the seed and the eight mask words in hex, and
// optionally the test-point word in hex (0 if absent). A top-up interval
// follows it with D, C and the stream words in hex.
// CUBES has one pattern per line as care bits "chain flop value", flop 0 next
// to the scan input. OUT of encode holds the lines "seed", "channels",
// "patterns", "left_out" (patterns not encoded), "misses" (care bits of the
// encoded patterns that the loads miss, from the model's own check) and
// "stream" (the words in hex).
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
               "       fault_patterns loads RECORDS PATTERNS SHIFT_LEN K OUT\n"
               "       fault_patterns encode CUBES PATTERNS SHIFT_LEN FILL_SEED OUT\n");
  return 2;
}

void print_schedule(const uvl::CaptureCfg& cap, int k) {
  for (const auto& pulse : uvl::capture_schedule(cap, k))
    std::printf("%d %d %d\n", pulse.offset, pulse.pulse_a ? 1 : 0, pulse.pulse_b ? 1 : 0);
}

bool read_records(const char* path, std::vector<uvl::IntervalRecord>& records) {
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
    record.tp_word = static_cast<uint16_t>(tp_word.empty() ? 0 : std::strtoul(tp_word.c_str(), nullptr, 16));

    // Top-up fields
    int patterns = 0;
    int channels = 0;
    if (fields >> patterns >> channels) {
      record.topup_patterns = patterns;
      record.topup_channels = channels;
      std::string word;
      while (fields >> word) record.stream.push_back(std::strtoull(word.c_str(), nullptr, 16));
    }
    records.push_back(record);
  }
  return !records.empty();
}

bool read_cubes(const char* path, std::vector<uvl::TestCube>& cubes) {
  std::ifstream file(path);
  if (!file) return false;
  std::string line;
  while (std::getline(file, line)) {
    if (!line.empty() && line[0] == '#') continue;
    std::istringstream fields(line);
    uvl::TestCube cube;
    uvl::CareBit bit;
    int value = 0;
    while (fields >> bit.chain >> bit.flop >> value) {
      bit.value = value != 0;
      cube.bits.push_back(bit);
    }
    cubes.push_back(cube);
  }
  return !cubes.empty();
}

int encode(int argc, char** argv) {
  if (argc != 7) return usage();
  std::vector<uvl::TestCube> cubes;
  if (!read_cubes(argv[2], cubes)) {
    std::fprintf(stderr, "fault_patterns: cannot read cubes from %s\n", argv[2]);
    return 1;
  }
  uvl::RunConfig cfg;
  cfg.pattern_last = std::atoi(argv[3]) - 1;
  cfg.shift_len = std::atoi(argv[4]);
  const uint64_t fill_seed = std::strtoull(argv[5], nullptr, 0);
  const uvl::TopupSolution solution = uvl::solve_topup(cfg, cubes, fill_seed);

  uvl::IntervalRecord record;
  uvl::apply_topup(record, solution);
  const auto misses = uvl::topup_misses(cfg, record, solution.encoded);

  std::FILE* out = std::fopen(argv[6], "w");
  if (!out) {
    std::fprintf(stderr, "fault_patterns: cannot write %s\n", argv[6]);
    return 1;
  }
  std::fprintf(out, "seed %016" PRIx64 "\nchannels %d\npatterns %d\nequations %d\nleft_out", solution.seed,
               solution.channels, solution.patterns, solution.equations);
  for (int p : solution.left_out) std::fprintf(out, " %d", p);
  std::fprintf(out, "\nmisses %zu\nstream", misses.size());
  for (uint64_t word : solution.stream) std::fprintf(out, " %016" PRIx64, word);
  std::fprintf(out, "\n");
  return std::fclose(out) == 0 ? 0 : 1;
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

  if (std::strcmp(argv[1], "encode") == 0) return encode(argc, argv);
  if (std::strcmp(argv[1], "loads") != 0 || argc != 7) return usage();

  std::vector<uvl::IntervalRecord> written;
  if (!read_records(argv[2], written)) {
    std::fprintf(stderr, "fault_patterns: cannot read records from %s\n", argv[2]);
    return 1;
  }
  const long patterns = std::strtol(argv[3], nullptr, 10);
  const int shift_len = std::atoi(argv[4]);
  const int k = std::atoi(argv[5]);

  // The run takes seeds, capture settings, masks, test-point words and top-up
  // streams from the image
  uvl::place_tables(written);
  const uvl::OtpImage image = uvl::build_image(written, static_cast<int>(written.size()));
  const bool topup_image = uvl::image_version(written) == uvl::kHeaderVersionTopup;
  uvl::RunConfig cfg;
  cfg.pattern_last = static_cast<int>(patterns) - 1;
  cfg.shift_len = shift_len;
  std::FILE* out = std::fopen(argv[6], "wb");
  if (!out) {
    std::fprintf(stderr, "fault_patterns: cannot write %s\n", argv[6]);
    return 1;
  }

  for (size_t interval = 0; interval < written.size(); interval++) {
    std::array<uint64_t, uvl::kRecordWords> words{};
    const uint32_t base = uvl::kRecordBase + uvl::kRecordStride * static_cast<uint32_t>(interval);
    for (int n = 0; n < uvl::kRecordWords; n++) words[n] = image.word(base + static_cast<uint32_t>(n));
    uvl::IntervalRecord record = uvl::record_from_words(words);
    const uint64_t tp_word = record.tp_word;
    if (topup_image) {
      uvl::record_topup_from_word(record, image.word(base + uvl::kRecordWordTopup));
      for (int n = 0; n < record.stream_len; n++)
        record.stream.push_back(image.word(record.stream_addr + static_cast<uint32_t>(n)));
    }

    std::printf("interval %d seed %016" PRIx64 " pulses_a %d pulses_b %d b_first %d stagger %d low_toggle %d tp %04" PRIx64
                " mask",
                record.index, record.seed, record.cap.pulses_a, record.cap.pulses_b, record.cap.b_first ? 1 : 0,
                record.cap.stagger, record.low_toggle, tp_word);
    for (int n = 0; n < uvl::kChainGroups; n++) std::printf(" %016" PRIx64, record.mask[n]);
    std::printf(" topup %d %d %d\n", record.topup_patterns, record.topup() ? record.topup_channels : 0,
                record.topup() ? record.stream_len : 0);
    print_schedule(record.cap, k);

    if (record.topup()) {
      for (const auto& pattern : uvl::topup_loads(cfg, record)) {
        for (const uvl::Bits512& chain_si : pattern) std::fwrite(chain_si.data(), sizeof(uint64_t), chain_si.size(), out);
      }
      continue;
    }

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
