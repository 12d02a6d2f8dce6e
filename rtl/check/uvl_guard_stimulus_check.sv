// Low-toggle and capture-train check invariants
module uvl_guard_stimulus_check
  import uvl_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    // Shared bundles, only some fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_guard_t seq_guard_events,
    input seq_prpg_t  seq_prpg_ctrl,
    input occ_guard_t occ_guard_events,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       log_run_start,
    input logic       toggle_step_q1,
    input logic       toggle_window_start_q1,
    input logic       toggle_load_commit_q1,
    input logic       toggle_reseed_step_q1,
    input logic       train_start_q1,
    input logic       train_pulse_a_q1,
    input logic       train_pulse_b_q1,
    input logic       train_shift_q1,
    input logic       toggle_load_window_q,
    input logic       train_open_q
);

  logic [7:0] events_q1;
  logic [7:0] events;
  logic       out_of_reset_q;
  logic       window_seen_q;
  logic       train_seen_q;

  assign events_q1 = {
    toggle_step_q1,
    toggle_window_start_q1,
    toggle_load_commit_q1,
    toggle_reseed_step_q1,
    train_start_q1,
    train_pulse_a_q1,
    train_pulse_b_q1,
    train_shift_q1
  };
  assign events = {
    seq_prpg_ctrl.step,
    seq_guard_events.window_start,
    seq_guard_events.load_commit,
    toggle_load_commit_q1,
    occ_guard_events.capture_start,
    occ_guard_events.capture_pulse_a,
    occ_guard_events.capture_pulse_b,
    occ_guard_events.shift_pulse
  };

  // Window start and capture start seen since the run started
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
      window_seen_q  <= 1'b0;
      train_seen_q   <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
      if (log_run_start) begin
        window_seen_q <= 1'b0;
        train_seen_q  <= 1'b0;
      end else begin
        window_seen_q <= window_seen_q | toggle_window_start_q1;
        train_seen_q  <= train_seen_q | train_start_q1;
      end
    end
  end

  // Registered events
  // Each flag is the event of the cycle before, and no event is seen in the
  // first cycle after rst_n.
  a_events_clear_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !out_of_reset_q |-> events_q1 == '0);

  a_events_registered :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q |-> events_q1 == $past(
      events
  ));

  // Load window
  // The flag stays clear from rst_n and from a run start until the run's
  // first window start.
  a_load_window_after_window_start :
  assert property (@(posedge clk) disable iff (!rst_n) toggle_load_window_q |-> window_seen_q);

  // Capture trains
  // A train is open only after a capture start of the same run, and a shift
  // pulse closes it.
  a_train_open_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) train_open_q |-> train_seen_q);

  a_train_closed_at_shift :
  assert property (@(posedge clk) disable iff (!rst_n)
      train_shift_q1 && !train_start_q1 |=> !train_open_q);

endmodule
