// Separation of the phase-shifter and compactor tables, and the share of
// random test cubes that the manufacturing-mode streams can encode
#include <cstdio>
#include <cstdlib>
#include <random>
#include <vector>

#include "uvl_model.h"

namespace {

constexpr int kRepeatSteps = 2000;
constexpr int kShiftLen = 200;
constexpr int kPatternsPerRun = 64;

void print_examples(const std::vector<uvl::ChainRelation>& relations, const char* what) {
  for (size_t n = 0; n < relations.size() && n < 3; n++) {
    std::printf("  for example chain %d %s chain %d, %d shift%s later\n", relations[n].chain, what,
                relations[n].earlier, relations[n].distance, relations[n].distance == 1 ? "" : "s");
  }
}

}  // namespace

int main(int argc, char** argv) {
  const int runs = argc > 1 ? std::atoi(argv[1]) : 4;
  if (runs < 1) {
    std::fprintf(stderr, "usage: table_figures [RUNS]\n");
    return 2;
  }

  const auto repeats = uvl::phase_shifter_repeats(kRepeatSteps, false);
  std::printf("phase shifter: %zu chain pairs repeat within %d ring steps\n", repeats.size(), kRepeatSteps);
  print_examples(repeats, "repeats");

  const auto stream_free = uvl::phase_shifter_repeats(kShiftLen, true);
  std::printf("phase shifter: %zu chain pairs repeat within %d shifts whatever the channel streams\n",
              stream_free.size(), kShiftLen);
  print_examples(stream_free, "repeats");

  const auto cancellations = uvl::compactor_cancellations(kShiftLen);
  int neighbours = 0;
  for (const auto& relation : cancellations) {
    if (relation.distance == 1 && relation.chain == relation.earlier + 1) neighbours++;
  }
  std::printf("compactor: %zu chain pairs and distances cancel within %d shifts, %d of them neighbouring chains "
              "one shift apart\n",
              cancellations.size(), kShiftLen, neighbours);
  print_examples(cancellations, "cancels");

  // Runs of 64 patterns at L = 200, one random cube per pattern
  uvl::RunConfig cfg;
  cfg.mode = 1;
  cfg.shift_len = kShiftLen;
  cfg.pattern_last = kPatternsPerRun - 1;
  for (int care_bits : {20, 40, 60}) {
    std::mt19937_64 rng(static_cast<uint64_t>(care_bits));
    int cubes = 0;
    int encoded = 0;
    for (int run = 0; run < runs; run++) {
      std::vector<uvl::TestCube> run_cubes;
      for (int pattern = 0; pattern < kPatternsPerRun; pattern++) {
        run_cubes.push_back(uvl::random_cube(kShiftLen, care_bits, rng));
      }
      const uvl::MfgSolution solution = uvl::solve_compressed(cfg, run_cubes, rng());
      cubes += kPatternsPerRun;
      encoded += kPatternsPerRun - static_cast<int>(solution.unencodable.size());
    }
    std::printf("cubes of %d care bits: %d of %d encoded (%.2f%%)\n", care_bits, encoded, cubes,
                100.0 * encoded / cubes);
  }
  return 0;
}
