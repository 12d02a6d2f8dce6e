// Compactor aliasing between neighbouring chains at the top level
#include <cstdio>

#include "tests.h"

namespace uvl {

namespace {

// Both domains pulse once on the same edge (B first, stagger 0), so an
// inverted capture stays in its own flop and every pattern unloads exactly
// the two faulty bits.
const CaptureCfg kSingleEdge{1, 1, true, 0};

// Chains 100 and 101 sit in group 1. With the earlier columns
// {r, r + 1 + g, r + 9 + 7g} chain 101's column was x times chain 100's, so an
// error on chain 100 at unload shift t and one on chain 101 at shift t + 1
// left the MISR unchanged.
constexpr int kChain = 100;

RunSpec alias_spec(uint64_t seed, int flop) {
  std::mt19937_64 rng(seed);
  const int length = 24, intervals = 2, patterns = 8;
  RunSpec spec = basic_spec(length, intervals, patterns, seed);
  spec.records.resize(intervals);
  for (int i = 0; i < intervals; ++i) {
    spec.records[size_t(i)].index = i;
    spec.records[size_t(i)].seed = rng() | 1;
    spec.records[size_t(i)].cap = kSingleEdge;
  }
  make_records(spec, rng, false, 0);

  // Flop p unloads at shift L - 1 - p, so flop p - 1 of the next chain
  // unloads one shift later
  spec.faults = {{Fault::INVERT, kChain, flop, 0, 1 << 30}, {Fault::INVERT, kChain + 1, flop - 1, 0, 1 << 30}};
  return spec;
}

// The pair must end as a fail. Each fault alone is checked in the model first,
// so that a pass of the pair can only come from the two errors cancelling.
int test_alias_neighbour_chains(const TestContext& t) {
  const int flop = 1 + int(t.seed % 23);
  RunSpec spec = alias_spec(t.seed, flop);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  for (const Fault& fault : spec.faults) {
    PartitionConfig alone = spec.part;
    alone.faults = {fault};
    if (predict(spec.cfg, spec.records, alone).result != kResultFail)
      h.error("flop " + std::to_string(fault.flop) + " of chain " + std::to_string(fault.chain) +
              " alone is not a fail in the model");
  }

  std::printf("faults: flop %d of chain %d and flop %d of chain %d inverted in every capture\n", flop, kChain,
              flop - 1, kChain + 1);
  RunPrediction p = run_and_check(h, spec);
  expect_eq(h, "model result", uint64_t(p.result), kResultFail);
  expect_eq(h, "RESULT", result_code(h.read(kRegResult)), kResultFail);
  return h.errors();
}

const bool registered = register_tests({
    {"alias_neighbour_chains", test_alias_neighbour_chains},
});

}  // namespace

}  // namespace uvl
