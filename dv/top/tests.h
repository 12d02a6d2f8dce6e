// Shared helpers of the top-level tests
#pragma once

#include <cstdint>
#include <initializer_list>
#include <map>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "harness.h"

namespace uvl {

struct TestContext {
  int argc;
  char** argv;
  uint64_t seed;
  std::string name;  // the registered name
};

using TestFunction = int (*)(const TestContext&);
std::map<std::string, TestFunction>& test_registry();
bool register_tests(std::initializer_list<std::pair<const char*, TestFunction>> tests);

struct RunSpec {
  RunConfig cfg;
  PartitionConfig part;  // fault-free partition with its X sources
  std::vector<Fault> faults;
  std::vector<IntervalRecord> records;
  uint32_t droop = 0x10000040;
  uint32_t wdog_qch = 4096, wdog_otp = 1024, wdog_reset = 65535, wdog_progress = 4096;
};

struct Log {
  uint32_t result, cause, class_lo, class_hi, retries, sig_lo, sig_hi, otp_status, status;
};

// Figures the README quotes, printed as "metric name value"
void metric(const char* name, long long value);

CaptureCfg random_capture(std::mt19937_64& rng);
uint32_t run_register(const RunConfig& cfg);
uint32_t mode_register(const RunConfig& cfg);
void make_records(RunSpec& spec, std::mt19937_64& rng, bool random_caps = true,
                  int extra_masked = 4);
PartitionConfig faulty(const RunSpec& spec);
// Configuration registers of a spec in the order configure() writes them
std::vector<std::pair<uint32_t, uint32_t>> config_writes(const RunSpec& spec);
void configure(Harness& h, const RunSpec& spec);
// The register file's model after configure() over one side, and START
// from the same side when started is set
RegisterModel configured_model(const RunSpec& spec, RequestSide side = kSideApb,
                               bool started = true);
void load_image(Harness& h, const RunSpec& spec);
void start(Harness& h);
void begin(Harness& h, const RunSpec& spec);
Log read_log(Harness& h);
void expect_eq(Harness& h, const char* what, uint64_t seen, uint64_t expected);
void expect_error_pair(Harness& h, bool error);
void expect_idle_outputs(Harness& h);

// End of a run stopped by an abort or a BIST fault
struct StopExpect {
  uint32_t result = kResultAborted;
  uint32_t cause = 0;
  uint32_t cause_mask = ~0u;  // CAUSE bits compared with cause
  int rh_req_rises = 1;       // 0 for a quiesce cancel
  bool shifted = true;        // the stop came after the first shift
  uint64_t max_cycles = 50000;
};
// Waits for the run end and checks RESULT, CAUSE, the rh_req rises, the
// completed handoff, the idle outputs and the error pair
Log expect_stopped_run(Harness& h, const StopExpect& expect);
void expect_prediction(Harness& h, const Log& log, const RunPrediction& p);
void expect_shift_span(Harness& h, const RunSpec& spec, int windows = 0);
RunPrediction run_and_check(Harness& h, RunSpec& spec, bool power_on = true,
                            uint64_t max_cycles = 2000000);
RunSpec basic_spec(int length, int intervals, int patterns, uint64_t seed);
// Draws a fault active in run patterns first to last on a chain that the
// interval's mask leaves open, until the model predicts an intermittent run
void pick_intermittent_fault(RunSpec& spec, std::mt19937_64& rng, int interval, int first,
                             int last);

// After a run that ended without a handoff, the partition stays functional
// and RESULT and the run lock stay released for four times the self-check's
// safe-state delay
void expect_functional_after(Harness& h);
// LOG_CLEAR, then a run with every port accepting quickly, which must pass
void expect_next_run(Harness& h, RunSpec& spec);

// Fail FIFO through FIFO_HEAD and FIFO_POP, oldest first, until empty
std::vector<DiagEntry> drain_fifo(Harness& h, int limit = 64);
// DIAG_RUN, DIAG_CLEAN, FIFO_STATUS and the FIFO contents against the model
void expect_diag_log(Harness& h, const RunPrediction& p);
std::string entry_text(const DiagEntry& entry);

// Makes interval a top-up interval of patterns deterministic patterns from
// random cubes of care_bits bits (channels 0 lets the solver pick C), places
// the tables and streams, redraws the masks and refills the signatures.
// Returns the cubes as encoded, pattern p in entry p.
std::vector<TestCube> add_topup(RunSpec& spec, int interval, int patterns, int channels, int care_bits,
                                std::mt19937_64& rng);
// Hands the cubes of interval to the harness's care-bit check
void check_cubes(Harness& h, const RunSpec& spec, int interval, const std::vector<TestCube>& cubes);

}  // namespace uvl
