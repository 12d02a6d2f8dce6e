// Watchdogs on the run's waits
//
// Each configured wait has its own timer, restarted when the wait starts and, for
// the OTP, on every read issued, because the limit is per read, and at every run
// start. The OTP count is held between runs. The progress timer runs through the
// whole run, restarts on every progress strobe and is held, not cleared, during
// the other waits and droop pauses, so a stall split by an OTP read still adds
// up. The pulse timer trusts only the shift and capture pulses that the clock
// controller issued in the windows, and its expiry is a progress timeout too.
module uvl_guard_watchdog
  import uvl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Shared bundles, only some fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t         access_unit_cfg,
    input seq_guard_t   seq_guard_events,
    input store_guard_t store_guard_status,
    input isol_guard_t  isol_guard_status,
    input occ_guard_t   occ_guard_events,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         log_run_start,
    input logic         log_in_run,
    input logic         log_exit_run_q,
    input logic         log_stop_q,
    input logic         count_flush_seen_q,

    output logic watchdog_qch_expired_q,
    output logic watchdog_otp_expired_q,
    output logic watchdog_ack_expired_q,
    output logic watchdog_progress_expired_q,
    output logic watchdog_qch_expired_inv_q,
    output logic watchdog_otp_expired_inv_q,
    output logic watchdog_ack_expired_inv_q,
    output logic watchdog_progress_expired_inv_q
);

  // Registered waits
  logic watchdog_qch_wait_q;
  logic watchdog_ready_wait_q;
  logic watchdog_qch_timed;
  logic watchdog_qch_request;
  logic watchdog_run_start_q;
  logic watchdog_otp_wait_q;
  logic watchdog_otp_issue_q;
  logic watchdog_ack_wait_q;
  logic watchdog_pause_q;
  logic watchdog_run_active_q;
  logic watchdog_progress_q;
  logic watchdog_progress_wait;
  logic watchdog_progress_hold;
  logic watchdog_accepted_q;
  logic watchdog_pulse_q;
  logic watchdog_windows;
  logic watchdog_stall_expired_q;
  logic watchdog_stall_expired_inv_q;
  logic watchdog_wait_expired_q;
  logic watchdog_wait_expired_inv_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watchdog_qch_wait_q   <= 1'b0;
      watchdog_ready_wait_q <= 1'b0;
      watchdog_run_start_q  <= 1'b0;
      watchdog_otp_wait_q   <= 1'b0;
      watchdog_otp_issue_q  <= 1'b0;
      watchdog_ack_wait_q   <= 1'b0;
      watchdog_pause_q      <= 1'b0;
      watchdog_run_active_q <= 1'b0;
      watchdog_progress_q   <= 1'b0;
      watchdog_accepted_q   <= 1'b0;
      watchdog_pulse_q      <= 1'b0;
    end else begin
      watchdog_qch_wait_q   <= isol_guard_status.qch_wait;
      watchdog_ready_wait_q <= isol_guard_status.ready_wait;
      watchdog_run_start_q  <= log_run_start;
      watchdog_otp_wait_q   <= store_guard_status.otp_wait;
      watchdog_otp_issue_q  <= store_guard_status.otp_issue;
      watchdog_ack_wait_q   <= isol_guard_status.ack_wait;
      watchdog_pause_q      <= isol_guard_status.pause;
      watchdog_run_active_q <= seq_guard_events.run_active;
      watchdog_progress_q   <= seq_guard_events.progress;
      watchdog_accepted_q   <= isol_guard_status.all_accepted;
      watchdog_pulse_q      <= occ_guard_events.shift_pulse | occ_guard_events.capture_start;
    end
  end

  // A run counts as active from its start, so a sequencer that never raises
  // run_active still times out.
  assign watchdog_progress_wait = watchdog_run_active_q | log_in_run;
  assign watchdog_progress_hold = watchdog_qch_timed
                                | watchdog_otp_wait_q
                                | watchdog_ack_wait_q
                                | watchdog_pause_q;

  // The Q-channel timer also bounds the wait for every port to be back in run
  // before the request. uvl_isol goes from that wait straight into the answer
  // wait, so the timer restarts when it sees qch_wait rise in the ready wait,
  // and the answer wait gets its full bound from the QREQn fall.
  assign watchdog_qch_timed = watchdog_qch_wait_q | watchdog_ready_wait_q;
  assign watchdog_qch_request = watchdog_ready_wait_q & isol_guard_status.qch_wait;

  uvl_guard_timer u_timer_qch (
      .clk                (clk),
      .rst_n              (rst_n),
      .timer_wait         (watchdog_qch_timed),
      .timer_hold         (1'b0),
      .timer_restart      (watchdog_qch_request),
      .timer_limit        (access_unit_cfg.wdog_qch),
      .timer_expired_q    (watchdog_qch_expired_q),
      .timer_expired_inv_q(watchdog_qch_expired_inv_q)
  );

  // A run can start while a read of the run before is still outstanding,
  // and that read may already have fired the timer. The new run waits for it,
  // so its bound restarts at the run start as well as at every read issued.
  // We hold the count between runs, because the register file takes START
  // against the log of the cycle before and an expiry just ahead of the START
  // would be logged into the new run.
  uvl_guard_timer u_timer_otp (
      .clk                (clk),
      .rst_n              (rst_n),
      .timer_wait         (watchdog_otp_wait_q),
      .timer_hold         (!log_in_run),
      .timer_restart      (watchdog_otp_issue_q | watchdog_run_start_q),
      .timer_limit        (access_unit_cfg.wdog_otp),
      .timer_expired_q    (watchdog_otp_expired_q),
      .timer_expired_inv_q(watchdog_otp_expired_inv_q)
  );

  uvl_guard_timer u_timer_ack (
      .clk                (clk),
      .rst_n              (rst_n),
      .timer_wait         (watchdog_ack_wait_q),
      .timer_hold         (1'b0),
      .timer_restart      (1'b0),
      .timer_limit        (access_unit_cfg.wdog_reset),
      .timer_expired_q    (watchdog_ack_expired_q),
      .timer_expired_inv_q(watchdog_ack_expired_inv_q)
  );

  uvl_guard_timer u_timer_progress (
      .clk                (clk),
      .rst_n              (rst_n),
      .timer_wait         (watchdog_progress_wait),
      .timer_hold         (watchdog_progress_hold),
      .timer_restart      (watchdog_progress_q),
      .timer_limit        (access_unit_cfg.wdog_progress),
      .timer_expired_q    (watchdog_wait_expired_q),
      .timer_expired_inv_q(watchdog_wait_expired_inv_q)
  );

  // Pulses in the windows
  // From the last accept to the flush, an exit or a stop, the partition must
  // see a shift or capture pulse at least every GUARD_PULSE_CYCLES, apart
  // from the waits above. The longest gap of a healthy run is the 64 cycles
  // of the manufacturing prelude, or a record wait, which the OTP wait holds.
  assign watchdog_windows = log_in_run & watchdog_accepted_q & !log_exit_run_q & !log_stop_q
                          & !count_flush_seen_q;

  uvl_guard_timer u_timer_pulse (
      .clk                (clk),
      .rst_n              (rst_n),
      .timer_wait         (watchdog_windows),
      .timer_hold         (watchdog_progress_hold),
      .timer_restart      (watchdog_pulse_q),
      .timer_limit        (WDOG_W'(GUARD_PULSE_CYCLES)),
      .timer_expired_q    (watchdog_stall_expired_q),
      .timer_expired_inv_q(watchdog_stall_expired_inv_q)
  );

  assign watchdog_progress_expired_q = watchdog_wait_expired_q | watchdog_stall_expired_q;
  assign watchdog_progress_expired_inv_q = watchdog_wait_expired_inv_q
                                         & watchdog_stall_expired_inv_q;

endmodule
