// Names and helpers shared by the tests that force the sequencer's state and reports
#pragma once

#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "harness.h"

namespace uvl {

// Design names, for injection only
inline constexpr char kSeqRunReport[] = "top.uvl_top.u_seq.seq_access_status";
inline constexpr char kSeqState[] = "top.uvl_top.u_seq.state_q";
inline constexpr char kSeqTpFlop[] = "top.uvl_top.u_seq.tp_en_q";
inline constexpr char kSeqTpCommitFlop[] = "top.uvl_top.u_seq.tp_commit_q";
inline constexpr char kGuardExitOrder[] = "top.uvl_top.u_guard.u_log.log_exit_run_q";

// status_t: run_active, isol_busy, interval (4), pattern (8), tp_applied (16)
inline constexpr int kReportWidth = 30;
inline constexpr int kReportRunBit = kReportWidth - 1;
inline constexpr int kReportIsolatedBit = kReportWidth - 2;
inline constexpr int kSeqStateWidth = 10;
inline constexpr int kSeqIdleBit = 0;

// From an abort or a BIST fault to rh_req
inline constexpr uint64_t kHandoffBound = 256;
inline constexpr uint32_t kAbortCauses =
    kCauseAbort | kCauseDeny | kCauseDroop | kCauseAbortQuiesce;

inline std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

inline bool bit_of_signal(Harness& h, const char* path, int bit) {
  std::vector<uint32_t> words;
  if (!h.read_signal(path, words) || size_t(bit / 32) >= words.size()) return false;
  return words[size_t(bit / 32)] >> (bit % 32) & 1;
}

inline bool seq_idle(Harness& h) { return bit_of_signal(h, kSeqState, kSeqIdleBit); }

// Bits of the sequencer's report to the register file, forced through the
// port's force controls until released
class ReportForce {
 public:
  explicit ReportForce(Harness& h) : h_(h) {}

  bool found() {
    if (h_.signal_width(kSeqRunReport) == kReportWidth && h_.signal_exists(enable_path()) &&
        h_.signal_exists(value_path()) && h_.signal_width(kSeqState) == kSeqStateWidth)
      return true;
    h_.error(std::string("test setup: ") + kSeqRunReport +
             " with its force controls, or the sequencer's state, not found");
    return false;
  }

  bool value(int bit) { return bit_of_signal(h_, kSeqRunReport, bit); }

  bool force(int bit, bool level) { return force_bits(1u << bit, level); }

  bool force_bits(uint32_t select, bool level) {
    bool done = h_.write_signal(value_path(), {level ? select : 0u}) &&
                h_.write_signal(enable_path(), {select});
    if (!done) h_.error("could not force the sequencer's report");
    return done;
  }

  void release() {
    if (!h_.write_signal(enable_path(), {0u})) h_.error("could not release the report");
  }

 private:
  static std::string enable_path() { return std::string(kSeqRunReport) + "__VforceEn"; }
  static std::string value_path() { return std::string(kSeqRunReport) + "__VforceVal"; }

  Harness& h_;
};

// tp_en words: nonzero, each different from the one before
inline std::vector<uint16_t> changing_words(int count, std::mt19937_64& rng) {
  std::vector<uint16_t> words;
  while (int(words.size()) < count) {
    uint16_t word = uint16_t(rng());
    if (!word || (!words.empty() && word == words.back())) continue;
    words.push_back(word);
  }
  return words;
}

}  // namespace uvl
