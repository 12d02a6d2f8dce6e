// Sequencer stream slots of deterministic top-up intervals
//
// We keep D and C of the interval being loaded and tell each slot decision
// which stream slices its ring steps inject. Slot s of an attempt is injected
// by the ring step that loads the chain inputs of its shift. For slot 0 that
// is the step that follows the reseed, and for every later slot it is the
// step of slot s-1, so a decision mostly asks for the next slot's slice.
module uvl_seq_stream
  import uvl_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   run_idle,
    input  logic                   mode_mfg,
    input  logic [SHIFT_LEN_W-1:0] shift_last,
    input  logic [SHIFT_LEN_W-1:0] window_shift,
    input  logic [  PATTERN_W-1:0] window_pattern,
    input  logic                   window_load,
    input  logic                   window_flush,
    input  logic [  TOPUP_D_W-1:0] stream_patterns_new,
    input  logic [  TOPUP_C_W-1:0] stream_channels_new,
    input  logic                   stream_latch,
    output logic                   stream_needed,
    output logic                   stream_first,
    output logic                   stream_first_last,
    output logic                   stream_next,
    output logic                   stream_next_last,
    output logic [  TOPUP_C_W-1:0] stream_channels
);

  // Interval copy, taken with the reseed decision
  logic [TOPUP_D_W-1:0] patterns_q;
  logic [TOPUP_C_W-1:0] channels_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      patterns_q <= '0;
      channels_q <= '0;
    end else if (run_idle) begin
      patterns_q <= '0;
      channels_q <= '0;
    end else if (stream_latch) begin
      patterns_q <= stream_patterns_new;
      channels_q <= stream_channels_new;
    end
  end

  // The interval's first decision reads the staged record itself
  logic [TOPUP_D_W-1:0] patterns;
  logic [TOPUP_D_W-1:0] pattern;
  logic                 window_deterministic;
  logic                 window_last;
  logic                 window_before_last;
  logic                 shift_single;
  logic                 shift_at_last;
  logic                 shift_before_last;

  assign patterns = window_load ? stream_patterns_new : patterns_q;
  assign pattern = TOPUP_D_W'(window_pattern);
  assign window_deterministic = !mode_mfg && !window_flush && (pattern < patterns);
  assign window_last = window_deterministic && (pattern + 1'b1 == patterns);
  assign window_before_last = window_deterministic && (pattern + TOPUP_D_W'(2) == patterns);
  assign shift_single = (shift_last == '0);
  assign shift_at_last = (window_shift == shift_last);
  assign shift_before_last    = ((SHIFT_LEN_W + 1)'(window_shift) + 1'b1 == (SHIFT_LEN_W + 1)'(shift_last));

  // Slices of the decision
  assign stream_first = window_load && window_deterministic;
  assign stream_first_last = stream_first && window_last && shift_single;
  assign stream_next = window_deterministic && !(window_last && shift_at_last);
  assign stream_next_last  = stream_next
      && (shift_single ? window_before_last : (window_last && shift_before_last));
  assign stream_needed = stream_first || stream_next;
  assign stream_channels = channels_q;

endmodule
