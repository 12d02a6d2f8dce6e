// Test-point enables against the partition's integration rule
#include "tp_monitor.h"

#include <cstdio>

#include "Vuvl_top.h"
#include "harness.h"

namespace uvl {

namespace {

// A capture train has at most 4 domain A pulses on consecutive edges, so a
// fifth one means the gate passes clk again
constexpr int kFunctionalRunA = 5;
constexpr int kTakeoverGapA = 4;
constexpr int kTakeoverGapB = 2;
constexpr uint64_t kClearToRequest = 256;

}  // namespace

void TpMonitor::fail(Harness& h, const std::string& rule) {
  ++violations;
  Vuvl_top& top = h.pins();
  char state[160];
  std::snprintf(state, sizeof state,
                " (tp_en 0x%04x tp_mode %d scan_en %d clamp_en %d q_reqn %x rh_req %d rh_ack %d)",
                unsigned(top.tp_en), int(top.tp_mode), int(top.scan_en), int(top.clamp_en),
                unsigned(top.q_reqn), int(top.rh_req), int(top.rh_ack));
  h.error("test-point rule: " + rule + state);
}

void TpMonitor::clear_run_state() {
  windows_open_ = false;
  rh_req_risen_ = false;
  handoff_done_ = false;
  word_seen_in_run_ = false;
  clear_pending_ = false;
}

void TpMonitor::step(Harness& h) {
  Vuvl_top& top = h.pins();
  const uint64_t cycle = h.cycle();
  const bool rst_n = top.rst_n;
  const uint16_t tp_en = top.tp_en;
  const bool tp_mode = top.tp_mode;
  const bool scan_en = top.scan_en;
  const bool clamp = top.clamp_en;
  const bool rh_req = top.rh_req;
  const bool rh_ack = top.rh_ack;
  const bool ports_asleep = top.q_reqn == 0;
  const bool pulse_a = top.part_clk_a;
  const bool b_edge = top.clk_b;
  const bool pulse_b = b_edge && top.part_clk_b;
  char text[160];

  // Reset
  if (!rst_n) {
    if (tp_en || tp_mode) fail(h, "tp_en or tp_mode high while rst_n is low");
    clear_run_state();
    test_clocks_ = false;
    quiet_a_ = quiet_b_ = 0;
    run_a_ = 0;
    rst_n_prev_ = false;
    commit_pending_ = false;
    stray_word_ = false;
    tp_en_prev_ = tp_en;
    tp_mode_history_ = uint8_t(tp_mode_history_ << 1 | tp_mode);
    scan_en_prev2_ = scan_en_prev_;
    scan_en_prev_ = scan_en;
    rh_req_prev_ = rh_req;
    clamp_prev_ = clamp;
    return;
  }

  // Partition clocks
  quiet_a_ = pulse_a ? 0 : quiet_a_ + 1;
  if (b_edge) quiet_b_ = pulse_b ? 0 : quiet_b_ + 1;
  run_a_ = pulse_a ? run_a_ + 1 : 0;
  const bool shift = pulse_a && pulse_b && scan_en_prev2_;
  if (pulse_a || pulse_b) last_pulse_cycle_ = cycle;

  if (clamp && !clamp_prev_) clear_run_state();
  if (!test_clocks_ && clamp && quiet_a_ >= kTakeoverGapA && quiet_b_ >= kTakeoverGapB) {
    test_clocks_ = true;
    ++takeovers;
  }
  bool handback = test_clocks_ && (pulse_a || pulse_b) && rh_req_risen_ && rh_ack;
  bool runaway = test_clocks_ && run_a_ >= kFunctionalRunA;
  if (handback || runaway || (test_clocks_ && !clamp)) {
    test_clocks_ = false;
    ++handbacks;
    if (!tp_mode_forced && (tp_mode || (tp_mode_history_ & 0x7))) {
      std::snprintf(text, sizeof text,
                    "tp_mode high within four cycles of the functional clock pulse%s",
                    runaway ? " (part_clk_a ran freely without rh_ack)" : "");
      fail(h, text);
    }
  }

  // Run phase
  const bool rh_rise = rh_req && !rh_req_prev_;
  if (!clamp) windows_open_ = false;
  if (shift && clamp && test_clocks_ && !rh_req_risen_) windows_open_ = true;
  if (!scan_en && scan_en_prev_) scan_en_fall_cycle_ = cycle;
  if (!rh_req && rh_req_prev_ && rh_req_risen_) handoff_done_ = true;

  // A commit lands one edge before a shift edge. A word that no shift
  // followed, as when an ABORT or a retry order meets the commit, must meet
  // no pulse before the next change.
  const bool changed = tp_en != tp_en_prev_ && rst_n_prev_ && !tp_en_forced;
  if (commit_pending_) {
    commit_pending_ = false;
    if (!shift) stray_word_ = true;
  }
  if (stray_word_ && (pulse_a || pulse_b)) {
    std::snprintf(text, sizeof text,
                  "tp_en took 0x%04x at cycle %llu, not one clk edge before a shift edge, and a "
                  "partition clock pulsed under it",
                  unsigned(tp_en_prev_), (unsigned long long)stray_cycle_);
    fail(h, text);
    stray_word_ = false;
  }
  if (changed) {
    stray_word_ = false;
    changes.push_back(TpChange{cycle, tp_en});
    if (!tp_en) clear_cycle_ = cycle;
    if (scan_en && scan_en_prev_) {
      commit_pending_ = true;
      stray_cycle_ = cycle;
      if (clamp && test_clocks_ && !rh_req_risen_) windows_open_ = true;
    } else if (tp_en) {
      std::snprintf(text, sizeof text,
                    "tp_en changed from 0x%04x to 0x%04x in a cycle with scan_en low",
                    unsigned(tp_en_prev_), unsigned(tp_en));
      fail(h, text);
    } else {
      clear_pending_ = true;
      clear_pending_cycle_ = cycle;
    }
  }

  // A clear with scan_en low must be the exit's first step: no pulse and no
  // new word before rh_req rises
  if (clear_pending_ && !rh_rise) {
    const char* broken = nullptr;
    if ((pulse_a || pulse_b) && cycle > clear_pending_cycle_)
      broken = "a partition clock pulsed";
    else if (tp_en)
      broken = "tp_en was set again";
    else if (cycle - clear_pending_cycle_ > kClearToRequest)
      broken = "256 cycles passed";
    if (broken) {
      std::snprintf(text, sizeof text,
                    "tp_en cleared with scan_en low at cycle %llu, not by the exit: %s before "
                    "rh_req rose",
                    (unsigned long long)clear_pending_cycle_, broken);
      fail(h, text);
      clear_pending_ = false;
    }
  }

  // Exit request: the word is zero from the exit's scan_en fall on. The
  // self-check's safe state clears it on the edge at which rh_req rises.
  if (rh_rise && !tp_en_forced) {
    if (tp_en) fail(h, "tp_en nonzero as rh_req rose");
    if (word_seen_in_run_ && scan_en_fall_cycle_ > last_pulse_cycle_ &&
        clear_cycle_ > scan_en_fall_cycle_ && clear_cycle_ != cycle) {
      std::snprintf(text, sizeof text,
                    "tp_en cleared at cycle %llu, after the exit's scan_en fall at cycle %llu",
                    (unsigned long long)clear_cycle_, (unsigned long long)scan_en_fall_cycle_);
      fail(h, text);
    }
  }
  if (rh_rise) {
    rh_req_risen_ = true;
    windows_open_ = false;
    clear_pending_ = false;
  }

  // Levels
  if (tp_en) {
    words_seen |= tp_en;
    word_seen_in_run_ = true;
  }
  if (tp_en && !tp_en_forced) {
    if (!clamp)
      fail(h, "tp_en nonzero with clamp_en low");
    else if (!ports_asleep)
      fail(h, "tp_en nonzero with a q_reqn high");
    else if (!windows_open_)
      fail(h, "tp_en nonzero outside the run's windows");
  }
  if (tp_mode) ++tp_mode_cycles;
  if (tp_mode && !tp_mode_forced) {
    if (!clamp)
      fail(h, "tp_mode high with clamp_en low");
    else if (!test_clocks_)
      fail(h, "tp_mode high while the partition clocks are not under test control");
    else if (handoff_done_)
      fail(h, "tp_mode high after rh_req fell");
  }
  if (tp_mode && tp_en) {
    ++enabled_cycles;
    if (!test_clocks_ || handoff_done_ || !clamp)
      fail(h, "control point enabled while the partition clocks run functionally or the "
              "partition is out of reset");
  }

  rst_n_prev_ = true;
  tp_en_prev_ = tp_en;
  tp_mode_history_ = uint8_t(tp_mode_history_ << 1 | tp_mode);
  scan_en_prev2_ = scan_en_prev_;
  scan_en_prev_ = scan_en;
  rh_req_prev_ = rh_req;
  clamp_prev_ = clamp;
}

}  // namespace uvl
