// Ring generator and MISR sequences for the galois check
//   seq_dump ring SEED STEPS     prints R_0 .. R_STEPS, one hex word a line
//   seq_dump jump SEED STEPS     prints R_STEPS only
//   seq_dump misr INIT           reads hex inputs from stdin, prints M after each
//   seq_dump toggle INTERVAL N   prints the low-toggle selector S_0 .. S_N
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "uvl_model.h"

namespace {

uint64_t parse_hex(const char* text) { return std::strtoull(text, nullptr, 16); }

int usage() {
  std::fprintf(stderr, "usage: seq_dump ring|jump SEED STEPS, seq_dump misr INIT, or seq_dump toggle INTERVAL N\n");
  return 2;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 3) return usage();

  if (std::strcmp(argv[1], "ring") == 0 || std::strcmp(argv[1], "jump") == 0) {
    if (argc != 4) return usage();
    const bool every = std::strcmp(argv[1], "ring") == 0;
    uint64_t ring = parse_hex(argv[2]);
    const long steps = std::strtol(argv[3], nullptr, 10);
    for (long n = 0; n < steps; n++) {
      if (every) std::printf("%016" PRIx64 "\n", ring);
      ring = uvl::ring_step(ring);
    }
    std::printf("%016" PRIx64 "\n", ring);
    return 0;
  }

  if (std::strcmp(argv[1], "toggle") == 0) {
    if (argc != 4) return usage();
    const int interval = static_cast<int>(std::strtol(argv[2], nullptr, 10));
    const long steps = std::strtol(argv[3], nullptr, 10);
    for (long p = 0; p <= steps; p++) std::printf("%02x\n", uvl::toggle_selector(interval, static_cast<int>(p)));
    return 0;
  }

  if (std::strcmp(argv[1], "misr") == 0) {
    if (argc != 3) return usage();
    uint64_t misr = parse_hex(argv[2]);
    char line[64];
    while (std::fgets(line, sizeof line, stdin)) {
      misr = uvl::misr_step(misr, parse_hex(line));
      std::printf("%016" PRIx64 "\n", misr);
    }
    return 0;
  }

  return usage();
}
