// Clock controller proof wrapper, clk side
module uvl_occ_formal
  import uvl_pkg::*;
(
    input  logic      clk,
    input  logic      clk_b,
    input  logic      rst_b_n,
    input  logic      rst_release,
    input  seq_occ_t  seq_occ_free,
    input  isol_occ_t isol_occ_free,
    input  logic      force_safe_free,
    output logic      rst_n,
    output logic      part_clk_a,
    output logic      part_clk_b,
    output logic      gate_a_latched,
    output logic      gate_b_latched,
    output logic      gate_a_enable,
    output logic      gate_b_enable,
    output logic      capture_start,
    output logic      capture_done,
    output logic      capture_busy,
    output logic      train_stop,
    output cap_cfg_t  train_cfg,
    output logic      functional_clocks
);

  // Reset, released once in step with clk
  logic rst_n_q;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n_q | rst_release;
  end

  assign rst_n = rst_n_q;

  // Inputs from the clk units, held between clk edges
  seq_occ_t    seq_occ_q;
  isol_occ_t   isol_occ_q;
  guard_isol_t guard_isol_q;

  always_ff @(posedge clk) begin
    seq_occ_q                 <= seq_occ_free;
    isol_occ_q                <= isol_occ_free;
    guard_isol_q.force_safe   <= force_safe_free;
    guard_isol_q.hold_quiesce <= force_safe_free;
  end

  logic       tp_mode;
  occ_seq_t   occ_seq_status;
  occ_isol_t  occ_isol_status;
  occ_guard_t occ_guard_events;
  occ_state_e occ_guard_state;

  uvl_occ u_occ (
      .clk             (clk),
      .clk_b           (clk_b),
      .rst_n           (rst_n),
      .rst_b_n         (rst_b_n),
      .seq_occ_ctrl    (seq_occ_q),
      .isol_occ_ctrl   (isol_occ_q),
      .guard_isol_force(guard_isol_q),
      .part_clk_a      (part_clk_a),
      .part_clk_b      (part_clk_b),
      .tp_mode         (tp_mode),
      .occ_seq_status  (occ_seq_status),
      .occ_isol_status (occ_isol_status),
      .occ_guard_events(occ_guard_events),
      .occ_guard_state (occ_guard_state)
  );

  // Environment as the sequencer and uvl_isol drive it
  always_comb begin
    if (rst_n) begin
      assume (seq_occ_q.capture_cfg.stagger != 3'd7);
      assume (!(isol_occ_q.takeover && isol_occ_q.handback));
    end
  end

  // The train is built from the setting of the cycle before capture_start
  cap_cfg_t accept_cfg_q;
  cap_cfg_t train_cfg_q;

  always_ff @(posedge clk) begin
    accept_cfg_q <= seq_occ_q.capture_cfg;
    if (occ_guard_events.capture_start) begin
      train_cfg_q <= accept_cfg_q;
    end
  end

  assign gate_a_latched = u_occ.u_gate_a.clk_gate_enable_latched;
  assign gate_b_latched = u_occ.u_gate_b.clk_gate_enable_latched;
  assign gate_a_enable = u_occ.gate_a_enable_q;
  assign gate_b_enable = u_occ.gate_b_enable_q;
  assign capture_start = occ_guard_events.capture_start;
  assign capture_done = occ_seq_status.capture_done;
  assign capture_busy = occ_seq_status.capture_busy;
  assign train_stop        = seq_occ_q.stop || !seq_occ_q.run || isol_occ_q.handback
      || guard_isol_q.force_safe;
  assign train_cfg = train_cfg_q;
  assign functional_clocks = occ_isol_status.functional_clocks;

  // Test-point mode
  // A gate enable that is no counted test pulse passes a functional edge.
  // tp_mode may be high only once both gates have passed no functional edge
  // for the takeover's least off time, and falls as the handback or the safe
  // state is ordered.
  localparam int unsigned OffCycles = 4;

  logic       functional_enable;
  logic [2:0] functional_quiet_q;
  logic       tp_stop_past_q;

  assign functional_enable = (u_occ.gate_a_enable_q
      && !(occ_guard_events.shift_pulse || occ_guard_events.capture_pulse_a))
      || (u_occ.gate_b_enable_q
      && !(occ_guard_events.shift_pulse || occ_guard_events.capture_pulse_b));

  always_ff @(posedge clk) begin
    if (!rst_n || functional_enable) begin
      functional_quiet_q <= '0;
    end else if (functional_quiet_q != 3'(OffCycles)) begin
      functional_quiet_q <= functional_quiet_q + 1'b1;
    end
    tp_stop_past_q <= isol_occ_q.handback || guard_isol_q.force_safe || !rst_n;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!tp_mode || (!functional_enable && functional_quiet_q == 3'(OffCycles)));
      assert (!tp_mode || !tp_stop_past_q);
    end
  end

endmodule
