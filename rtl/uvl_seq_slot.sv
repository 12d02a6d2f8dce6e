// Sequencer slot pipeline
//
// Every decided slot runs the same strobe pattern, counted in cycles after the
// decision: the shift and sample strobes in the cycle that ends one edge
// before the shift edge, the decompressor sample or stream step one edge after
// it and the ring step two edges after it. A manufacturing sync slot has only
// the tester sync strobe, in the ring step's place, and no sample or step. The
// stream step of a top-up interval's first slot goes with the reseed, one
// cycle before the step that follows it. The pipeline is a few short shift
// registers, one per kind of strobe, because a slot's step can still be in
// flight when the next slot is decided.
module uvl_seq_slot
  import uvl_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               slot_flush_pipe,
    input  logic                               mode_mfg,
    input  logic                               decide_go,
    input  logic                               decide_reseed,
    input  logic                               decide_stream_first,
    input  logic                               decide_stream_first_last,
    input  logic                               decide_stream_next,
    input  logic                               decide_stream_next_last,
    input  logic                               slot_prelude,
    input  logic                               slot_sync,
    input  logic                               slot_sync_odd,
    input  logic                               slot_hold,
    input  logic                               slot_clear,
    input  logic        [NUM_CHAIN_GROUPS-1:0] slot_selection,
    output logic                               slot_shift,
    output logic                               slot_step,
    output logic                               slot_reseed,
    output logic                               slot_ring_clear,
    output logic        [NUM_CHAIN_GROUPS-1:0] slot_hold_groups,
    output logic                               slot_decomp_sample,
    output logic                               slot_stream_step,
    output logic                               slot_stream_last,
    output seq_tester_t                        slot_tester_frame
);

  // Taps, in cycles after the decision cycle
  localparam int unsigned SlotShiftTap = 2;
  localparam int unsigned SlotSampleTap = 4;
  localparam int unsigned SlotStepTap = 5;

  logic [ SlotShiftTap:0] shift_pipe_q;
  logic [SlotSampleTap:0] sample_pipe_q;
  logic [SlotSampleTap:0] stream_pipe_q;
  logic [SlotSampleTap:0] stream_last_pipe_q;
  logic                   stream_first_q;
  logic                   stream_first_last_q;
  logic [  SlotStepTap:0] step_pipe_q;
  logic [  SlotStepTap:0] hold_pipe_q;
  logic [  SlotStepTap:0] sync_pipe_q;
  logic [  SlotStepTap:0] odd_pipe_q;
  logic                   reseed_q;
  logic                   prestep_q;
  logic                   clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_pipe_q  <= '0;
      sample_pipe_q <= '0;
      step_pipe_q   <= '0;
      hold_pipe_q   <= '0;
      sync_pipe_q   <= '0;
      odd_pipe_q    <= '0;
      reseed_q      <= 1'b0;
      prestep_q     <= 1'b0;
    end else if (slot_flush_pipe) begin
      shift_pipe_q  <= '0;
      sample_pipe_q <= '0;
      step_pipe_q   <= '0;
      hold_pipe_q   <= '0;
      sync_pipe_q   <= '0;
      odd_pipe_q    <= '0;
      reseed_q      <= 1'b0;
      prestep_q     <= 1'b0;
    end else begin
      shift_pipe_q  <= {shift_pipe_q[SlotShiftTap-1:0], decide_go && !slot_prelude};
      sample_pipe_q <= {sample_pipe_q[SlotSampleTap-1:0], decide_go && mode_mfg && !slot_sync};
      step_pipe_q   <= {step_pipe_q[SlotStepTap-1:0], decide_go && !slot_sync};
      hold_pipe_q   <= {hold_pipe_q[SlotStepTap-1:0], decide_go && slot_hold};
      sync_pipe_q   <= {sync_pipe_q[SlotStepTap-1:0], decide_go && slot_sync};
      odd_pipe_q    <= {odd_pipe_q[SlotStepTap-1:0], slot_sync_odd};
      reseed_q      <= decide_reseed;
      prestep_q     <= reseed_q;
    end
  end

  // Stream steps of deterministic slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_pipe_q       <= '0;
      stream_last_pipe_q  <= '0;
      stream_first_q      <= 1'b0;
      stream_first_last_q <= 1'b0;
    end else if (slot_flush_pipe) begin
      stream_pipe_q       <= '0;
      stream_last_pipe_q  <= '0;
      stream_first_q      <= 1'b0;
      stream_first_last_q <= 1'b0;
    end else begin
      stream_pipe_q       <= {stream_pipe_q[SlotSampleTap-1:0], decide_stream_next};
      stream_last_pipe_q  <= {stream_last_pipe_q[SlotSampleTap-1:0], decide_stream_next_last};
      stream_first_q      <= decide_stream_first;
      stream_first_last_q <= decide_stream_first_last;
    end
  end

  // Ring clear, once at the start of a manufacturing run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= slot_clear;
    end
  end

  assign slot_shift             = shift_pipe_q[SlotShiftTap];
  assign slot_step              = step_pipe_q[SlotStepTap] | prestep_q;
  assign slot_reseed            = reseed_q;
  assign slot_ring_clear        = clear_q;
  assign slot_hold_groups       = hold_pipe_q[SlotStepTap] ? slot_selection : '0;
  assign slot_decomp_sample     = sample_pipe_q[SlotSampleTap];
  assign slot_stream_step       = stream_pipe_q[SlotSampleTap] | stream_first_q;
  assign slot_stream_last       = stream_last_pipe_q[SlotSampleTap] | stream_first_last_q;
  assign slot_tester_frame.sync = sync_pipe_q[SlotStepTap];
  assign slot_tester_frame.odd  = sync_pipe_q[SlotStepTap] & odd_pipe_q[SlotStepTap];

endmodule
