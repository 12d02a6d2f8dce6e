// Own path to the safe state
//
// Once a run whose ports have all accepted is leaving early or has ended, or a
// Q-channel timeout has been taken, the reset handoff must be requested. If
// uvl_isol has not raised it within GUARD_BACKSTOP_CYCLES, we force the safe
// state into the isolation and clock-gate output flops and keep it until
// rst_n. The exit order is remembered past the end of the run, and the run end
// counts as well, because a sequencer with a broken state can drop its run
// flag without ever ordering the exit. A Q-channel timeout counts only while
// the entry's answer wait is in force, because the one of a cancel's wake wait
// or of the wait for the ports before the request ends the run without clamp
// or handoff. The register file holds its run lock on our term while the
// isolation sequence runs, while we count and in the safe state.
module uvl_guard_backstop
  import uvl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Shared bundles, only some fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input isol_guard_t isol_guard_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input isol_state_e isol_guard_state,

    input logic log_run_start,
    input logic log_in_run,
    input logic log_run_end,
    input logic log_exit_run_q,
    input logic log_qch_timeout_q,

    output logic        backstop_armed,
    output logic        backstop_run_lock_q,
    output guard_isol_t guard_isol_force
);

  localparam int unsigned BACKSTOP_W = $clog2(GUARD_BACKSTOP_CYCLES + 1);
  localparam logic [BACKSTOP_W-1:0] BACKSTOP_LAST = BACKSTOP_W'(GUARD_BACKSTOP_CYCLES - 1);

  logic                  backstop_accepted_seen_q;
  logic                  backstop_handoff_seen_q;
  logic                  backstop_exit_seen_q;
  logic                  backstop_qch_seen_q;
  logic                  backstop_qch_wait_q;
  logic                  backstop_requested_q;
  logic                  backstop_answered_q;
  logic                  backstop_qch_answer;
  logic [BACKSTOP_W-1:0] backstop_count_q;
  logic                  backstop_force_q;
  logic                  backstop_isol_running;

  // Q-channel answer wait
  // The answer wait starts at the first rise of qch_wait in a run and ends at
  // its first fall. uvl_isol takes no answer once the guard's watchdog can
  // have expired, so the timeout of an answer wait is logged before qch_wait
  // falls, and any later one belongs to a wake wait. One logged before the
  // rise belongs to the ready wait, in which no QREQn has fallen.
  assign backstop_qch_answer = log_qch_timeout_q && !backstop_answered_q
                             && (backstop_requested_q || isol_guard_status.qch_wait);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backstop_qch_wait_q <= 1'b0;
    end else begin
      backstop_qch_wait_q <= isol_guard_status.qch_wait;
    end
  end

  // Run history
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backstop_accepted_seen_q <= 1'b0;
      backstop_handoff_seen_q  <= 1'b0;
      backstop_exit_seen_q     <= 1'b0;
      backstop_qch_seen_q      <= 1'b0;
      backstop_requested_q     <= 1'b0;
      backstop_answered_q      <= 1'b0;
    end else if (log_run_start) begin
      backstop_accepted_seen_q <= 1'b0;
      backstop_handoff_seen_q  <= 1'b0;
      backstop_exit_seen_q     <= 1'b0;
      backstop_qch_seen_q      <= 1'b0;
      backstop_requested_q     <= 1'b0;
      backstop_answered_q      <= 1'b0;
    end else begin
      // A run that ends without the handoff counts as an exit order
      if (log_exit_run_q || log_run_end) begin
        backstop_exit_seen_q <= 1'b1;
      end
      if (backstop_qch_answer) begin
        backstop_qch_seen_q <= 1'b1;
      end
      if (isol_guard_status.qch_wait) begin
        backstop_requested_q <= 1'b1;
      end
      if (backstop_qch_wait_q && !isol_guard_status.qch_wait) begin
        backstop_answered_q <= 1'b1;
      end
      if (log_in_run && isol_guard_status.all_accepted) begin
        backstop_accepted_seen_q <= 1'b1;
      end
      if (isol_guard_status.handoff_request) begin
        backstop_handoff_seen_q <= 1'b1;
      end
    end
  end

  // The arm condition is a level, so a port that accepts after the exit was
  // ordered still arms the timer. A run that was clamped and has ended with no
  // handoff request arms it too, whatever the sequencer and uvl_isol report,
  // and so does a partition clamped while the log sees no run at all, which
  // only a broken sequencer can cause.
  assign backstop_armed = !backstop_handoff_seen_q && !isol_guard_status.handoff_request
                        && ((backstop_accepted_seen_q
                             && (log_exit_run_q || backstop_exit_seen_q || !log_in_run))
                            || (isol_guard_status.all_accepted && !log_in_run)
                            || backstop_qch_answer || backstop_qch_seen_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backstop_count_q <= '0;
    end else if (!backstop_armed) begin
      backstop_count_q <= '0;
    end else if (backstop_count_q != BACKSTOP_LAST) begin
      backstop_count_q <= backstop_count_q + 1'b1;
    end
  end

  // Safe state, released only by rst_n
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backstop_force_q <= 1'b0;
    end else if (backstop_armed && backstop_count_q == BACKSTOP_LAST) begin
      backstop_force_q <= 1'b1;
    end
  end

  // Run lock through the isolation sequence, the count and the safe state
  // The arm rises with the run end in the log, one edge before RESULT leaves
  // running, so the registered lock takes over from the running code at the
  // same edge. The isolation sequence covers a run that the log ends while
  // the quiesce is still going on, before the arm can rise. It stops at the
  // done states, where the partition has been released, because a broken
  // sequencer can keep the isolation unit waiting there for ever.
  assign backstop_isol_running = isol_guard_status.busy
                               && (isol_guard_state != ISOL_EXIT_DONE)
                               && (isol_guard_state != ISOL_CANCEL_DONE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backstop_run_lock_q <= 1'b0;
    end else begin
      backstop_run_lock_q <= backstop_armed || backstop_force_q || backstop_isol_running;
    end
  end

  assign guard_isol_force.force_safe   = backstop_force_q;
  assign guard_isol_force.hold_quiesce = backstop_force_q;

endmodule
