// Test-point enables against the partition's integration rule, every clk cycle
#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace uvl {

class Harness;

struct TpChange {
  uint64_t cycle = 0;
  uint16_t word = 0;
};

class TpMonitor {
 public:
  // Called once per cycle after the rising edge, with the outputs settled
  void step(Harness& h);

  // Set by a test that holds a tp_en bit: the word's own rules are off, and
  // tp_mode and the control-point rule stay
  bool tp_en_forced = false;
  // Set by a test that holds tp_mode: its own rules are off, and the
  // control-point rule stays
  bool tp_mode_forced = false;

  // Observations for the tests
  std::vector<TpChange> changes;  // every change of tp_en outside rst_n
  uint16_t words_seen = 0;        // OR of every tp_en value
  uint64_t enabled_cycles = 0;    // tp_mode and a tp_en bit both high
  uint64_t tp_mode_cycles = 0;
  uint64_t takeovers = 0;
  uint64_t handbacks = 0;
  uint64_t violations = 0;

 private:
  void fail(Harness& h, const std::string& rule);
  void clear_run_state();

  // Port history
  bool rst_n_prev_ = false;
  uint16_t tp_en_prev_ = 0;
  bool scan_en_prev_ = false;
  bool scan_en_prev2_ = false;
  bool rh_req_prev_ = false;
  bool clamp_prev_ = false;
  uint8_t tp_mode_history_ = 0;  // bit n is tp_mode n cycles ago

  // Clocks: test control from the takeover gap until the first handback pulse
  int quiet_a_ = 0;
  int quiet_b_ = 0;
  int run_a_ = 0;
  bool test_clocks_ = false;

  // Run phase as the ports show it
  bool windows_open_ = false;
  bool rh_req_risen_ = false;
  bool handoff_done_ = false;
  uint64_t last_pulse_cycle_ = 0;
  uint64_t scan_en_fall_cycle_ = 0;
  uint64_t clear_cycle_ = 0;  // last change of tp_en to zero
  bool word_seen_in_run_ = false;

  bool commit_pending_ = false;
  bool stray_word_ = false;
  uint64_t stray_cycle_ = 0;

  // A clear with scan_en low is legal only as the exit's first step, which
  // the rise of rh_req shows later
  bool clear_pending_ = false;
  uint64_t clear_pending_cycle_ = 0;
};

}  // namespace uvl
