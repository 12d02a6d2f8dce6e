// Sequencer capture timer
//
// The timer starts with the decision of a window's last slot and reads 4 in
// the cycle that ends at the last shift edge, so its value is the edge offset
// from that shift plus four. The capture setting of an interval and the last
// pulse and next shift offsets are worked out once, when the interval's first
// window is decided, and the timer compares against them.
module uvl_seq_capture
  import uvl_pkg::*;
#(
    parameter int unsigned SCAN_EN_K = 2
) (
    input  logic     clk,
    input  logic     rst_n,
    input  logic     mode_mfg,
    input  logic     run_windows,
    input  logic     run_idle,
    input  cap_cfg_t capture_cfg_new,
    input  logic     capture_latch,
    input  logic     capture_start,
    input  logic     capture_active,
    input  logic     capture_abandon,
    output cap_cfg_t capture_cfg,
    output logic     capture_boundary,
    output logic     capture_scan_off,
    output logic     capture_strobe_due,
    output logic     capture_commit,
    output logic     capture_release,
    output logic     capture_scan_rise
);

  localparam int unsigned TIMER_W = 5;
  // The latest rise of a legal setting is bit 19: A first, stagger 6, four
  // B pulses, with one or two partition scan-enable stages
  localparam int unsigned RISE_W = 20;

  localparam logic [TIMER_W-1:0] TimerStart = TIMER_W'(1);
  localparam logic [TIMER_W-1:0] TimerScanOff = TIMER_W'(4);
  localparam logic [TIMER_W-1:0] TimerCapture = TIMER_W'(SCAN_EN_K + 2);
  localparam logic [TIMER_W-1:0] TimerCommit = TIMER_W'(4);
  localparam logic [TIMER_W-1:0] TimerRelease = TIMER_W'(5);

  // Capture window arithmetic
  // tl is the last pulse and d the next shift edge, both in clk edges after
  // the last shift edge.
  logic [TIMER_W-1:0] capture_last_new;
  logic [TIMER_W-1:0] capture_next_new;

  always_comb begin
    logic [TIMER_W-1:0] first_pulse;
    logic [TIMER_W-1:0] first_pulse_even;
    logic [TIMER_W-1:0] last_a;
    logic [TIMER_W-1:0] start_b;
    logic [TIMER_W-1:0] last_b;
    logic [TIMER_W-1:0] next_raw;

    start_b          = '0;
    first_pulse      = TIMER_W'(SCAN_EN_K + 1);
    first_pulse_even = first_pulse + TIMER_W'(first_pulse[0]);
    if (capture_cfg_new.b_first) begin
      last_b = first_pulse_even + TIMER_W'({capture_cfg_new.pulses_b_m1, 1'b0});
      last_a = first_pulse_even + TIMER_W'(capture_cfg_new.stagger)
          + TIMER_W'(capture_cfg_new.pulses_a_m1);
    end else begin
      last_a  = first_pulse + TIMER_W'(capture_cfg_new.pulses_a_m1);
      start_b = first_pulse + TIMER_W'(capture_cfg_new.stagger);
      start_b = start_b + TIMER_W'(start_b[0]);
      last_b  = start_b + TIMER_W'({capture_cfg_new.pulses_b_m1, 1'b0});
    end
    capture_last_new = (last_a > last_b) ? last_a : last_b;
    next_raw         = capture_last_new + TIMER_W'(SCAN_EN_K + 1);

    // Manufacturing mode keeps the tester on its slot grid
    if (mode_mfg) begin
      capture_next_new = (next_raw + TIMER_W'(3)) & ~TIMER_W'(3);
    end else begin
      capture_next_new = next_raw + TIMER_W'(next_raw[0]);
    end
  end

  // Interval setting
  cap_cfg_t               capture_cfg_q;
  logic     [TIMER_W-1:0] capture_last_q;
  logic     [TIMER_W-1:0] capture_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_cfg_q  <= '0;
      capture_last_q <= '0;
      capture_next_q <= '0;
    end else if (capture_latch) begin
      capture_cfg_q  <= capture_cfg_new;
      capture_last_q <= capture_last_new;
      capture_next_q <= capture_next_new;
    end
  end

  // Timer
  logic [TIMER_W-1:0] capture_timer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_timer_q <= '0;
    end else if (capture_start) begin
      capture_timer_q <= TimerStart;
    end else if (capture_active) begin
      capture_timer_q <= capture_timer_q + 1'b1;
    end
  end

  // A one-shift window latches its interval's setting at the same slot
  logic [TIMER_W-1:0] capture_last;

  assign capture_last = capture_latch ? capture_last_new : capture_last_q;

  // Scan enable rise schedule
  // The rise can come one cycle after the decision of the next window's first
  // slot, which may already start the next capture or latch the next
  // interval's setting. Each capture therefore sets a bit in a shift register
  // when it starts, and bit 0 raises the scan enable.
  logic [RISE_W-1:0] scan_en_rise_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_en_rise_q <= '0;
    end else if (!run_windows) begin
      scan_en_rise_q <= '0;
    end else if (capture_start) begin
      scan_en_rise_q <= (scan_en_rise_q >> 1) | (RISE_W'(1) << (capture_last + TIMER_W'(3)));
    end else begin
      scan_en_rise_q <= scan_en_rise_q >> 1;
    end
  end

  // Shadow loads wait for the capture of the window that latched
  logic commit_pending_q;

  assign capture_commit  = capture_active && (capture_timer_q == TimerCommit) && commit_pending_q;
  assign capture_release = capture_active && (capture_timer_q == TimerRelease) && commit_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending_q <= 1'b0;
    end else if (run_idle || capture_abandon) begin
      commit_pending_q <= 1'b0;
    end else if (capture_latch) begin
      commit_pending_q <= 1'b1;
    end else if (capture_release) begin
      commit_pending_q <= 1'b0;
    end
  end

  // Timer events
  assign capture_cfg        = capture_cfg_q;
  assign capture_boundary   = capture_timer_q == capture_next_q;
  assign capture_scan_off   = capture_active && (capture_timer_q == TimerScanOff);
  assign capture_strobe_due = capture_active && (capture_timer_q == TimerCapture);
  assign capture_scan_rise  = scan_en_rise_q[0];

endmodule
