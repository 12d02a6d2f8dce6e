// One uvl_isol with its Q-channel ports, reset controller, OCC, sequencer and guard
//
// The models and the checks below follow the interface specification
// (Isolation, Droop, Reset of one domain) and the isolation contract between
// the units. Every run is logged as a list of event cycles and judged against
// the specified order when it ends. Droop timing is checked every cycle against
// a model of the two-flop synchronizer, the resume delay and the pause limit.
// The models update at the falling edge and read back their own state within
// one pass, so they use blocking assignments on purpose.
/* verilator lint_off BLKSEQ */
module tb_isol_env
  import uvl_pkg::*;
#(
    parameter int unsigned NUM_QPORTS  = 2,
    parameter int unsigned SEED_OFFSET = 0
) (
    output logic        finished,
    output int unsigned error_count
);
  localparam int unsigned ClkHalfPeriod = 1562;
  localparam int unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned RandomRuns = 600;
  localparam int ExitToRequestMax = 8;
  localparam int ReadyToRequestMax = 3;
  localparam int AnswerBoundMax = 20;
  localparam int Never = -1;

  // Clock, reset and bookkeeping
  logic clk;
  logic rst_n;
  int   cycle;
  int   run_count;

  initial begin
    clk       = 1'b0;
    rst_n     = 1'b0;
    cycle     = 0;
    run_count = 0;
  end

  always #(ClkHalfPeriod) clk = ~clk;

  initial begin
    finished    = 1'b0;
    error_count = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL: env %0d ports: cycle watchdog after %0d cycles", NUM_QPORTS, cycle);
      $fatal(1);
    end
  end

  string scenario = "reset";

  function automatic void report_error(input string message);
    error_count++;
    $display("ERROR env%0d cycle %0d (%s): %s", NUM_QPORTS, cycle, scenario, message);
    if (error_count > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // Unit under test
  cfg_t                         cfg;
  seq_isol_t                    seq_ctrl;
  occ_isol_t                    occ_status;
  guard_isol_t                  guard_force;
  logic        [NUM_QPORTS-1:0] q_acceptn;
  logic        [NUM_QPORTS-1:0] q_deny;
  logic        [NUM_QPORTS-1:0] q_active;
  logic                         rh_ack;
  logic                         droop_warn;
  logic        [NUM_QPORTS-1:0] q_reqn;
  logic                         clamp_en;
  logic                         scan_en;
  logic                         rh_req;
  isol_seq_t                    isol_seq;
  isol_occ_t                    isol_occ;
  isol_guard_t                  isol_guard;
  isol_state_e                  isol_state;

  uvl_isol #(
      .NUM_QPORTS(NUM_QPORTS)
  ) u_isol (
      .clk              (clk),
      .rst_n            (rst_n),
      .access_unit_cfg  (cfg),
      .seq_isol_ctrl    (seq_ctrl),
      .occ_isol_status  (occ_status),
      .guard_isol_force (guard_force),
      .q_acceptn        (q_acceptn),
      .q_deny           (q_deny),
      .q_active         (q_active),
      .rh_ack           (rh_ack),
      .droop_warn       (droop_warn),
      .q_reqn           (q_reqn),
      .clamp_en         (clamp_en),
      .scan_en          (scan_en),
      .rh_req           (rh_req),
      .isol_seq_status  (isol_seq),
      .isol_occ_ctrl    (isol_occ),
      .isol_guard_status(isol_guard),
      .isol_guard_state (isol_state)
  );

  // Scenario knobs
  bit debug = 0;
  typedef enum int {
    PORT_ACCEPT,
    PORT_DENY,
    PORT_SILENT
  } port_answer_e;

  port_answer_e port_answer                                                            [NUM_QPORTS];
  bit           port_wake_stuck                                                        [NUM_QPORTS];
  int           port_latency_fixed                                                     [NUM_QPORTS];
  int           port_wake_fixed                                                        [NUM_QPORTS];
  int           port_latency_max = 6;
  int           ack_latency_max = 6;
  bit           ack_never_rise = 0;
  bit           ack_never_fall = 0;
  int           occ_latency_max = 8;
  bit           occ_takeover_stuck = 0;
  int           abort_at = Never;  // cycles after entry, Never for none
  bit           guard_timeout_on = 1;  // guard model raises the Q-channel timeout exit
  int           windows_cycles = 40;
  bit           droop_on = 0;
  int           droop_period = 50;
  int           droop_high_max = 10;
  bit           start_run = 0;
  bit           seq_scan_glitch = 0;  // sequencer drives scan_en outside the windows
  bit           seq_ignores_deny = 0;  // sequencer leaves the deny to the unit

  // Q-channel ports
  typedef enum int {
    Q_RUN,
    Q_REQUESTED,
    Q_ACCEPTED,
    Q_DENIED,
    Q_SILENT,
    Q_EXITING,
    Q_STUCK
  } port_state_e;

  port_state_e port_state[NUM_QPORTS];
  int          port_count[NUM_QPORTS];
  bit          port_reset[NUM_QPORTS];  // partition reset seen while requested
  int          answer_at [NUM_QPORTS];
  bit          accepted  [NUM_QPORTS];
  bit          denied    [NUM_QPORTS];

  initial begin
    q_acceptn = '1;
    q_deny    = '0;
    q_active  = '0;
    for (int p = 0; p < NUM_QPORTS; p++) begin
      port_state[p]         = Q_RUN;
      port_answer[p]        = PORT_ACCEPT;
      port_wake_stuck[p]    = 1'b0;
      port_latency_fixed[p] = -1;
      port_wake_fixed[p]    = -1;
      port_count[p]         = 0;
      port_reset[p]         = 1'b0;
    end
  end

  // The guard overrides hold until reset, and so does their effect on the ports
  bit forced;

  always @(negedge clk) begin
    forced = rst_n && (forced || guard_force != '0);
  end

  always @(negedge clk) begin
    q_active <= NUM_QPORTS'($urandom);
    for (int p = 0; p < NUM_QPORTS; p++) begin
      if (!rst_n) begin
        port_state[p] = Q_RUN;
        q_acceptn[p]  = 1'b1;
        q_deny[p]     = 1'b0;
      end else begin
        if (rh_ack && port_state[p] != Q_RUN) begin
          port_reset[p] = 1'b1;
        end
        case (port_state[p])
          Q_RUN: begin
            if (!q_reqn[p]) begin
              port_reset[p] = 1'b0;
              port_count[p] = port_latency_fixed[p] >= 0 ? port_latency_fixed[p] :
                  $urandom_range(0, port_latency_max);
              port_state[p] = (port_answer[p] == PORT_SILENT) ? Q_SILENT : Q_REQUESTED;
            end
          end
          Q_REQUESTED, Q_SILENT: begin
            if (q_reqn[p]) begin
              if (!port_reset[p]) begin
                report_error($sformatf("port %0d: QREQn withdrawn before an answer", p));
              end
              port_state[p] = Q_RUN;
            end else if (port_state[p] == Q_REQUESTED) begin
              if (port_count[p] == 0) begin
                answer_at[p] = cycle;
                if (port_answer[p] == PORT_ACCEPT) begin
                  q_acceptn[p]  = 1'b0;
                  accepted[p]   = 1'b1;
                  port_state[p] = Q_ACCEPTED;
                end else begin
                  q_deny[p]     = 1'b1;
                  denied[p]     = 1'b1;
                  port_state[p] = Q_DENIED;
                end
              end else begin
                port_count[p]--;
              end
            end
          end
          Q_ACCEPTED, Q_DENIED: begin
            if (q_reqn[p]) begin
              port_count[p] = port_wake_fixed[p] >= 0 ? port_wake_fixed[p] :
                  $urandom_range(0, port_latency_max);
              port_state[p] = port_wake_stuck[p] ? Q_STUCK : Q_EXITING;
            end
          end
          Q_EXITING, Q_STUCK: begin
            if (!q_reqn[p] && !forced) begin
              report_error($sformatf("port %0d: QREQn fell before the port returned to run", p));
            end
            if (port_state[p] == Q_EXITING) begin
              if (port_count[p] == 0) begin
                q_acceptn[p]  = 1'b1;
                q_deny[p]     = 1'b0;
                port_state[p] = Q_RUN;
              end else begin
                port_count[p]--;
              end
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Reset controller
  int ack_count;

  initial begin
    rh_ack    = 1'b0;
    ack_count = 0;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      rh_ack    <= 1'b0;
      ack_count <= 0;
    end else if (rh_req != rh_ack) begin
      if (ack_count == 0) begin
        ack_count <= $urandom_range(1, ack_latency_max);
      end else if (ack_count == 1) begin
        if ((rh_req && !ack_never_rise) || (!rh_req && !ack_never_fall)) begin
          rh_ack <= rh_req;
        end
        ack_count <= 0;
      end else begin
        ack_count <= ack_count - 1;
      end
    end else begin
      ack_count <= 0;
    end
  end

  // OCC: leaves functional clocks at once on a takeover, reports test clocks
  // after a delay (or never), and returns to functional clocks on a handback
  // from any point of the takeover
  int occ_count;
  bit occ_to_test;

  initial begin
    occ_status  = '{test_clocks: 1'b0, functional_clocks: 1'b1};
    occ_count   = 0;
    occ_to_test = 1'b0;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      occ_status  = '{test_clocks: 1'b0, functional_clocks: 1'b1};
      occ_count   = 0;
      occ_to_test = 1'b0;
    end else if (isol_occ.handback && !occ_status.functional_clocks) begin
      occ_to_test = 1'b0;
      if (occ_count == 0) begin
        occ_count = $urandom_range(4, occ_latency_max);
      end else if (occ_count == 1) begin
        occ_status = '{test_clocks: 1'b0, functional_clocks: 1'b1};
        occ_count  = 0;
      end else begin
        occ_count--;
      end
    end else if (isol_occ.takeover && occ_status.functional_clocks) begin
      occ_status.functional_clocks = 1'b0;
      occ_to_test                  = 1'b1;
      occ_count                    = $urandom_range(4, occ_latency_max);
    end else if (occ_to_test && !occ_takeover_stuck) begin
      if (occ_count <= 1) begin
        occ_status.test_clocks = 1'b1;
        occ_to_test            = 1'b0;
      end else begin
        occ_count--;
      end
    end
  end

  // Guard: Q-channel watchdog
  // The ready wait before the request counts like an answer wait, and the
  // answer wait that follows it counts afresh from the QREQn fall. The guard
  // expires on the ready wait one cycle later than this model does on the
  // answer wait, which matters there because the unit still takes a port
  // back until then.
  int qch_wait_count;
  bit qch_wait_ready;
  bit qch_timeout;

  initial begin
    qch_wait_count = 0;
    qch_wait_ready = 1'b0;
    qch_timeout    = 1'b0;
  end

  always @(negedge clk) begin
    if (!rst_n || !seq_ctrl.entry) begin
      qch_wait_count <= 0;
      qch_wait_ready <= 1'b0;
      qch_timeout    <= 1'b0;
    end else if (isol_guard.qch_wait || isol_guard.ready_wait) begin
      int count = (isol_guard.ready_wait == qch_wait_ready) ? qch_wait_count : 0;
      qch_wait_ready <= isol_guard.ready_wait;
      qch_wait_count <= count + 1;
      if (count + 1 >= int'(cfg.wdog_qch) + int'(isol_guard.ready_wait)) begin
        qch_timeout <= 1'b1;
      end
    end else begin
      qch_wait_count <= 0;
    end
  end

  // Sequencer
  typedef enum int {
    S_IDLE,
    S_ENTRY,
    S_WINDOWS,
    S_EXIT,
    S_END
  } seq_state_e;

  seq_state_e seq_state;
  int         seq_count;

  initial begin
    seq_ctrl  = '0;
    seq_state = S_IDLE;
    seq_count = 0;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      seq_ctrl  <= '0;
      seq_state <= S_IDLE;
    end else begin
      case (seq_state)
        S_IDLE: begin
          seq_ctrl <= '0;
          if (start_run) begin
            seq_ctrl.entry <= 1'b1;
            seq_state      <= S_ENTRY;
            seq_count      <= 0;
          end
        end
        S_ENTRY: begin
          seq_count <= seq_count + 1;
          if (isol_seq.cancelled || isol_seq.exit_done) begin
            seq_state <= S_END;
          end else if (isol_seq.entry_done) begin
            seq_ctrl.windows <= 1'b1;
            seq_state        <= S_WINDOWS;
            seq_count        <= 0;
          end else begin
            if (qch_timeout && guard_timeout_on) begin
              seq_ctrl.exit <= 1'b1;
            end
            if ((isol_seq.denied && !seq_ignores_deny) ||
                (abort_at != Never && seq_count >= abort_at)) begin
              seq_ctrl.cancel <= 1'b1;
            end
            if (seq_scan_glitch) begin
              seq_ctrl.scan_en <= 1'($urandom_range(0, 1));
            end
          end
        end
        S_WINDOWS: begin
          seq_count <= seq_count + 1;
          if (seq_count >= windows_cycles || isol_seq.droop_abort ||
              (abort_at != Never && seq_count >= abort_at)) begin
            seq_ctrl.windows <= 1'b0;
            if (seq_scan_glitch) begin
              seq_ctrl.exit <= 1'b1;
              seq_state     <= S_EXIT;
            end else begin
              seq_ctrl.scan_en <= 1'b0;
              seq_ctrl.exit    <= !seq_ctrl.scan_en;
              seq_state        <= seq_ctrl.scan_en ? S_WINDOWS : S_EXIT;
            end
          end else if (!isol_seq.pause) begin
            seq_ctrl.scan_en <= 1'($urandom_range(0, 3) != 0);
          end
        end
        S_EXIT: begin
          seq_ctrl.exit <= 1'b1;
          if (seq_scan_glitch) begin
            seq_ctrl.scan_en <= 1'($urandom_range(0, 1));
          end
          if (isol_seq.exit_done || isol_seq.cancelled) begin
            seq_state <= S_END;
          end
        end
        default: begin
          seq_ctrl  <= '0;
          seq_state <= S_IDLE;
        end
      endcase
    end
  end

  // Droop source
  int droop_count;

  initial begin
    droop_warn  = 1'b0;
    droop_count = 0;
  end

  always @(negedge clk) begin
    if (!droop_on) begin
      droop_warn <= 1'b0;
    end else if (droop_count == 0) begin
      droop_warn <= ~droop_warn;
      droop_count <= droop_warn ? $urandom_range(
          1, droop_period
      ) : $urandom_range(
          1, droop_high_max
      );
    end else begin
      droop_count <= droop_count - 1;
    end
  end

  // Run log, sampled at every rising edge (values of the cycle that ends)
  int c_entry, c_req_fall, c_req_rise, c_clamp_rise, c_clamp_fall, c_takeover, c_test_clocks;
  int c_entry_done, c_exit, c_cancel, c_rh_rise, c_rh_fall, c_ack_rise, c_ack_fall;
  int c_handback, c_functional, c_done, c_ports_run, c_scan_last, c_force, c_hold;
  int c_end_request, c_ready, ready_since;
  bit done_exit, done_cancel, req_bounced, run_open;
  int answer_wait_cycles;
  bit answer_wait_over;
  int count_exit, count_cancel, count_timeout_exit, count_pause, count_droop_abort;
  int count_ready_wait, count_unrequested;

  logic [NUM_QPORTS-1:0] q_reqn_prev;
  logic clamp_prev, rh_req_prev, rh_ack_prev, entry_prev, seq_scan_en_prev;
  logic takeover_prev, handback_prev, entry_done_prev, force_prev, test_prev, functional_prev;
  logic exit_prev, cancel_prev;

  initial begin
    {count_exit, count_cancel, count_timeout_exit, count_pause, count_droop_abort} = '0;
    {count_ready_wait, count_unrequested}                                          = '0;
    ready_since                                                                    = 0;
  end

  task automatic open_run();
    // verilog_format: off
    c_entry = cycle;
    {c_req_fall, c_req_rise, c_clamp_rise, c_clamp_fall, c_takeover, c_test_clocks} = {6{Never}};
    {c_entry_done, c_exit, c_cancel, c_rh_rise, c_rh_fall, c_ack_rise, c_ack_fall} = {7{Never}};
    {c_handback, c_functional, c_done, c_ports_run, c_scan_last, c_force} = {6{Never}};
    {c_hold, c_end_request} = {2{Never}};
    // verilog_format: on
    c_ready            = ready_since;

    done_exit          = 1'b0;
    done_cancel        = 1'b0;
    req_bounced        = 1'b0;
    run_open           = 1'b1;
    answer_wait_cycles = 0;
    answer_wait_over   = 1'b0;
    for (int p = 0; p < NUM_QPORTS; p++) begin
      answer_at[p] = Never;
      accepted[p]  = 1'b0;
      denied[p]    = 1'b0;
    end
  endtask

  function automatic void first(ref int stamp, input bit condition);
    if (condition && stamp == Never) begin
      stamp = cycle;
    end
  endfunction

  // Droop reference: the warning reaches the state machine two edges late
  logic droop_hist0, droop_hist1;
  bit ref_pause;
  int ref_low_run;
  int ref_pause_len;
  bit ref_abort;

  always @(posedge clk) begin
    logic droop_seen;
    bit   bist_window;
    bit   abort_event;
    if (!rst_n) begin
      droop_hist0   <= 1'b0;
      droop_hist1   <= 1'b0;
      ref_pause     <= 1'b0;
      ref_low_run   <= 0;
      ref_pause_len <= 0;
      ref_abort     <= 1'b0;
    end else begin
      droop_seen  = droop_hist1;
      bist_window = seq_ctrl.windows && cfg.len.mode == MODE_BIST;
      abort_event = 1'b0;
      droop_hist0 <= droop_warn;
      droop_hist1 <= droop_hist0;

      // Pause length counts the cycles that end at this edge with the pause up
      if (ref_pause) begin
        if (ref_pause_len + 1 >= int'(cfg.droop_limit)) begin
          abort_event = 1'b1;
        end
        ref_pause_len <= ref_pause_len + 1;
      end else begin
        ref_pause_len <= 0;
      end
      if (seq_ctrl.windows && cfg.len.mode == MODE_MFG && droop_seen) begin
        abort_event = 1'b1;
      end

      if (!bist_window) begin
        ref_pause <= 1'b0;
      end else if (droop_seen) begin
        ref_pause   <= 1'b1;
        ref_low_run <= 0;
      end else if (ref_pause) begin
        ref_low_run <= ref_low_run + 1;
        if (ref_low_run + 1 >= ((cfg.droop_resume == 0) ? 1 : int'(cfg.droop_resume))) begin
          ref_pause <= 1'b0;
        end
      end

      if (abort_event) begin
        ref_abort <= 1'b1;
      end
      if (seq_state == S_IDLE) begin
        ref_abort <= 1'b0;
      end
    end
  end

  // Pause and droop abort, one cycle after the reference decided
  always @(posedge clk) begin
    if (rst_n && $past(rst_n) && c_force == Never) begin
      if (isol_seq.pause !== ref_pause) begin
        report_error($sformatf("pause %0b, expected %0b", isol_seq.pause, ref_pause));
      end
      if (isol_guard.pause !== isol_seq.pause) begin
        report_error("guard and sequencer see different pauses");
      end
      if (isol_seq.droop_abort && !ref_abort && seq_state != S_IDLE) begin
        report_error("droop abort without a cause");
      end
      if (ref_abort && !isol_seq.droop_abort && seq_state != S_IDLE && seq_ctrl.entry) begin
        report_error("droop abort missing");
      end
      if (isol_guard.droop_abort !== isol_seq.droop_abort) begin
        report_error("guard and sequencer see different droop aborts");
      end
    end
  end

  // Invariants and the run log
  always @(posedge clk) begin
    bit ports_in_run;
    ports_in_run = 1'b1;
    for (int p = 0; p < NUM_QPORTS; p++) begin
      ports_in_run &= port_state[p] == Q_RUN;
    end
    if (!ports_in_run) begin
      ready_since = Never;
    end else if (ready_since == Never) begin
      ready_since = cycle;
    end
    if (!rst_n) begin
      run_open <= 1'b0;
    end else begin
      if (seq_ctrl.entry && !entry_prev) begin
        open_run();
      end

      // Isolation invariants
      if (scan_en && !(clamp_en && q_reqn == '0)) begin
        report_error("scan_en without clamp and quiesce");
      end
      if (clamp_en && q_reqn != '0 && !guard_force.force_safe) begin
        report_error("clamp_en while a port is awake");
      end
      if (rh_req && !clamp_en) begin
        report_error("rh_req without clamp_en");
      end
      if (q_reqn != '0 && q_reqn != '1) begin
        report_error("ports requested separately");
      end
      if (isol_occ.takeover && isol_occ.handback) begin
        report_error("takeover and handback together");
      end
      if (isol_occ.takeover && !clamp_en) begin
        report_error("takeover without clamp");
      end
      if (isol_occ.handback && !(rh_req && c_ack_rise != Never)) begin
        report_error("handback before the partition reset");
      end
      if ((clamp_en || q_reqn == '0) && !isol_guard.busy && !guard_force.hold_quiesce) begin
        report_error("isolated while not busy");
      end
      if (isol_guard.handoff_request !== rh_req) begin
        report_error("handoff_request differs from rh_req");
      end
      if (isol_guard.all_accepted && run_open) begin
        for (int p = 0; p < NUM_QPORTS; p++) begin
          if (!accepted[p]) begin
            report_error($sformatf("all_accepted before port %0d accepted", p));
          end
        end
      end

      // scan_en follows the sequencer by one cycle while the entry is done
      if (scan_en !== (isol_seq.entry_done && seq_scan_en_prev && !force_prev)) begin
        report_error($sformatf(
                     "scan_en %0b, expected %0b",
                     scan_en,
                     isol_seq.entry_done && seq_scan_en_prev && !force_prev
                     ));
      end

      // force_safe reaches the outputs in one cycle and holds them
      if (force_prev && !(clamp_en && rh_req && !scan_en && q_reqn == '0)) begin
        report_error("outputs not safe one cycle after force_safe");
      end
      if (force_prev && (isol_seq.exit_done || isol_seq.cancelled)) begin
        report_error("run ended under force_safe");
      end
      if (guard_force.hold_quiesce && $past(guard_force.hold_quiesce) && q_reqn != '0) begin
        report_error("hold_quiesce did not hold QREQn low");
      end

      if (run_open) begin
        if (c_req_fall == Never && q_reqn == '1) begin
          c_ready = ready_since;
        end
        first(c_req_fall, q_reqn == '0 && q_reqn_prev != '0);
        if (c_req_fall != Never && q_reqn != '0 && q_reqn_prev == '0) begin
          if (c_req_rise != Never) begin
            req_bounced = 1'b1;
          end
          c_req_rise = cycle;
        end
        if (c_req_rise != Never && q_reqn == '0) begin
          req_bounced = 1'b1;
        end
        first(c_clamp_rise, clamp_en && !clamp_prev);
        first(c_clamp_fall, !clamp_en && clamp_prev);
        first(c_takeover, isol_occ.takeover && !takeover_prev);
        first(c_test_clocks, occ_status.test_clocks && !test_prev);
        first(c_entry_done, isol_seq.entry_done && !entry_done_prev);
        first(c_exit, seq_ctrl.exit && !exit_prev);
        first(c_cancel, seq_ctrl.cancel && !cancel_prev);
        first(c_end_request, seq_ctrl.exit || seq_ctrl.cancel);
        first(c_rh_rise, rh_req && !rh_req_prev);
        first(c_rh_fall, !rh_req && rh_req_prev);
        first(c_ack_rise, rh_ack && !rh_ack_prev);
        first(c_ack_fall, !rh_ack && rh_ack_prev && c_ack_rise != Never);
        first(c_handback, isol_occ.handback && !handback_prev);
        first(c_functional, occ_status.functional_clocks && !functional_prev);
        first(c_force, guard_force.force_safe);
        first(c_hold, guard_force.hold_quiesce);
        if (scan_en) begin
          c_scan_last = cycle;
        end
        count_pause += int'(isol_seq.pause);

        // The guard's watchdog expires when qch_wait has been high for
        // WDOG_QCH + 1 cycles in a row, counted from the flop that it registers
        if (isol_guard.qch_wait && !answer_wait_over) begin
          answer_wait_cycles++;
        end else if (answer_wait_cycles > 0) begin
          answer_wait_over = 1'b1;
        end
        first(c_ports_run, c_req_rise != Never && q_acceptn == '1 && q_deny == '0);
        if (isol_seq.exit_done || isol_seq.cancelled) begin
          if (c_done == Never) begin
            c_done      = cycle;
            done_exit   = isol_seq.exit_done;
            done_cancel = isol_seq.cancelled;
            check_run();
            count_exit += int'(done_exit);
            count_cancel += int'(done_cancel);
            count_timeout_exit += int'(done_exit && c_takeover == Never);
            count_droop_abort += int'(isol_seq.droop_abort);
          end
          if (isol_guard.cancelled !== isol_seq.cancelled) begin
            report_error("guard and sequencer see different cancels");
          end
        end
        if (!seq_ctrl.entry && entry_prev) begin
          run_open = 1'b0;
          run_count++;
        end
      end
    end

    q_reqn_prev      <= q_reqn;
    clamp_prev       <= clamp_en;
    rh_req_prev      <= rh_req;
    rh_ack_prev      <= rh_ack;
    entry_prev       <= seq_ctrl.entry;
    seq_scan_en_prev <= seq_ctrl.scan_en;
    takeover_prev    <= isol_occ.takeover;
    handback_prev    <= isol_occ.handback;
    entry_done_prev  <= isol_seq.entry_done;
    force_prev       <= guard_force.force_safe && rst_n;
    test_prev        <= occ_status.test_clocks;
    functional_prev  <= occ_status.functional_clocks;
    exit_prev        <= seq_ctrl.exit;
    cancel_prev      <= seq_ctrl.cancel;
  end

  // Order checks at the end of a run
  function automatic void expect_before(input int earlier, input int later, input string what);
    if (earlier == Never || later == Never || !(earlier < later)) begin
      report_error($sformatf("order: %s (%0d, %0d)", what, earlier, later));
    end
  endfunction

  function automatic void expect_never(input int stamp, input string what);
    if (stamp != Never) begin
      report_error($sformatf("%s at %0d in a cancelled run", what, stamp));
    end
  endfunction

  // A run that ends in the wait for the ports asks for nothing and ends as
  // cancelled, on an abort, the guard's timeout after WDOG_QCH or the unit's
  // own bound
  function automatic void check_unrequested();
    count_unrequested++;
    expect_never(c_clamp_rise, "clamp_en");
    expect_never(c_rh_rise, "rh_req");
    expect_never(c_takeover, "takeover");
    expect_never(c_entry_done, "entry_done");
    if (!done_cancel) begin
      report_error("run without a request did not end as cancelled");
    end
    if (c_scan_last != Never) begin
      report_error("scan_en in a run without a request");
    end
    if (c_end_request == Never && c_done - c_entry < int'(cfg.wdog_qch) + 16) begin
      report_error($sformatf("ready wait left after %0d cycles on no request", c_done - c_entry));
    end
    if (c_cancel == Never && c_exit != Never && c_exit - c_entry < int'(cfg.wdog_qch)) begin
      report_error($sformatf("ready wait timed out after %0d cycles", c_exit - c_entry));
    end
    if (c_ready != Never && c_ready + ReadyToRequestMax < c_entry + int'(cfg.wdog_qch) - 2 &&
        (c_end_request == Never || c_ready + ReadyToRequestMax < c_end_request)) begin
      report_error("every port back in run in time, but no request");
    end
  endfunction

  function automatic void check_run();
    bit all_accepted = 1'b1;
    bit any_deny = 1'b0;
    bit any_silent = 1'b0;
    int last_answer = c_req_fall;
    int last_accept = c_req_fall;
    bit stuck_answered = 1'b0;
    bit answer_expired = answer_wait_cycles > int'(cfg.wdog_qch);
    for (int p = 0; p < NUM_QPORTS; p++) begin
      all_accepted &= accepted[p];
      any_deny |= denied[p];
      any_silent |= (answer_at[p] == Never);
      stuck_answered |= port_wake_stuck[p] && answer_at[p] != Never;
      if (answer_at[p] != Never && answer_at[p] > last_answer) begin
        last_answer = answer_at[p];
      end
      if (accepted[p] && answer_at[p] > last_accept) begin
        last_accept = answer_at[p];
      end
    end

    // A port that returns to run later than the unit can see it has been
    // left on the wait bound, like a stuck one
    for (int p = 0; p < NUM_QPORTS; p++) begin
      stuck_answered |= answer_at[p] != Never && (c_ports_run == Never || c_done - c_ports_run < 3);
    end
    if (c_req_fall == Never) begin
      check_unrequested();
      return;
    end

    // QREQn falls once, on every port, and rises once, and it falls as soon
    // as every port has been back in run for the synchronizer delay
    expect_before(c_entry, c_req_fall, "entry before QREQn low");
    if (req_bounced) begin
      report_error("QREQn toggled more than once in a run");
    end
    if (c_ready == Never || c_ready >= c_req_fall) begin
      report_error("QREQn fell with a port out of run");
    end else if (c_req_fall > c_entry + 1 && c_req_fall > c_ready + ReadyToRequestMax) begin
      report_error($sformatf(
                   "QREQn fell %0d cycles after entry and %0d after the ports were ready",
                   c_req_fall - c_entry,
                   c_req_fall - c_ready
                   ));
    end
    if (c_req_fall - c_entry > int'(cfg.wdog_qch) + 1) begin
      report_error($sformatf(
                   "QREQn fell %0d cycles after entry, past WDOG_QCH", c_req_fall - c_entry));
    end
    count_ready_wait += int'(c_req_fall > c_entry + 1);

    if (c_clamp_rise == Never) begin
      // Quiesce cancel
      if (!done_cancel) begin
        report_error("run without clamp did not end as cancelled");
      end
      if (!any_deny && c_cancel == Never) begin
        report_error("cancelled without a deny or an abort");
      end
      expect_never(c_rh_rise, "rh_req");
      expect_never(c_takeover, "takeover");
      expect_never(c_entry_done, "entry_done");
      expect_never(c_handback, "handback");
      if (c_exit != Never && c_exit <= c_req_rise) begin
        report_error("exit before the wake in a cancelled run");
      end
      if (c_scan_last != Never) begin
        report_error("scan_en in a cancelled run");
      end
      if (any_silent) begin
        report_error("cancel completed with a port that never answered");
      end
      if (answer_expired) begin
        report_error("cancel completed after the guard's Q-channel timeout");
      end
      expect_before(last_answer, c_req_rise, "every answer before QREQn high");
      if (!stuck_answered) begin
        expect_before(c_ports_run, c_done, "ports back in run before cancelled");
      end
      if (!isol_seq.denied && any_deny) begin
        report_error("deny not reported");
      end
    end else begin
      // Exit, after a full entry or the Q-channel timeout
      bit timeout_exit = !all_accepted;
      if (!done_exit) begin
        report_error("clamped run did not end with exit_done");
      end
      if (timeout_exit) begin
        if (!answer_expired && c_exit == Never) begin
          report_error("clamp without every port accepted and without a timeout");
        end
        if (c_clamp_rise - c_req_fall > int'(cfg.wdog_qch) + AnswerBoundMax) begin
          report_error($sformatf(
                       "timeout exit %0d cycles after QREQn low", c_clamp_rise - c_req_fall));
        end
        if (c_exit != Never) begin
          expect_before(c_exit, c_clamp_rise, "timeout exit before clamp");
          if (c_rh_rise - c_exit > ExitToRequestMax) begin
            report_error($sformatf("rh_req %0d cycles after the timeout exit", c_rh_rise - c_exit));
          end
        end
        if (c_clamp_rise - c_req_fall < int'(cfg.wdog_qch)) begin
          report_error("timeout exit before the Q-channel timeout");
        end
        expect_never(c_takeover, "takeover in a timeout exit");
        expect_before(c_ack_rise, c_req_rise, "partition reset before QREQn high");
      end else begin
        if (any_deny) begin
          report_error("clamp after a deny");
        end
        expect_before(last_accept, c_clamp_rise, "every accept before clamp");
        if (c_cancel != Never && c_cancel <= last_accept) begin
          report_error("abort before the last accept still clamped");
        end
        if (c_end_request != Never) begin
          expect_before(c_end_request, c_rh_rise, "exit or abort before rh_req");
          if (c_rh_rise - c_end_request > ExitToRequestMax) begin
            report_error($sformatf("rh_req %0d cycles after exit", c_rh_rise - c_end_request));
          end
        end
      end
      expect_before(c_req_fall, c_clamp_rise, "QREQn low before clamp");
      if (c_takeover != Never) begin
        expect_before(c_clamp_rise, c_takeover, "clamp before takeover");
        expect_before(c_takeover, c_handback, "takeover before handback");
      end
      if (c_entry_done != Never) begin
        expect_before(c_takeover, c_entry_done, "takeover before entry_done");
        expect_before(c_test_clocks, c_entry_done, "test clocks before entry_done");
      end
      if (c_scan_last != Never) begin
        expect_before(c_scan_last, c_rh_rise, "scan_en low before rh_req");
      end
      expect_before(c_clamp_rise, c_rh_rise, "clamp before rh_req");
      expect_before(c_rh_rise, c_ack_rise, "rh_req before rh_ack");
      if (c_handback != Never) begin
        expect_before(c_ack_rise, c_handback, "rh_ack before handback");
        expect_before(c_functional, c_rh_fall, "functional clocks before rh_req low");
      end else if (c_takeover != Never) begin
        report_error("clocks taken over but never handed back");
      end
      expect_before(c_ack_rise, c_rh_fall, "rh_ack high before rh_req low");
      if (ack_never_fall) begin
        if (c_clamp_fall - c_rh_fall < int'(cfg.wdog_reset)) begin
          report_error("clamp released before the reset acknowledge timeout");
        end
      end else begin
        expect_before(c_rh_fall, c_ack_fall, "rh_req low before rh_ack low");
        expect_before(c_ack_fall, c_clamp_fall, "rh_ack low before clamp low");
      end
      if (c_hold != Never && c_hold < c_clamp_fall) begin
        if (c_req_rise != Never) begin
          report_error("QREQn rose under hold_quiesce");
        end
        if (c_done - c_clamp_fall < int'(cfg.wdog_qch)) begin
          report_error("wake under hold_quiesce ended before the Q-channel timeout");
        end
      end else if (stuck_answered) begin
        expect_before(c_clamp_fall, c_req_rise, "clamp low before QREQn high");
        if (c_done - c_req_rise < int'(cfg.wdog_qch)) begin
          report_error("wake ended before the Q-channel timeout");
        end
      end else begin
        expect_before(c_clamp_fall, c_req_rise, "clamp low before QREQn high");
        if (c_ports_run == Never || c_done < c_ports_run) begin
          report_error("exit_done before every port woke");
        end
      end
    end
  endfunction

  // Helpers for the scenarios
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic randomize_cfg(input bit mfg);
    cfg              = cfg_t'({$urandom, $urandom, $urandom, $urandom});
    cfg.len.mode     = mfg ? MODE_MFG : MODE_BIST;
    cfg.droop_resume = 12'($urandom_range(0, 12));
    cfg.droop_limit  = 16'($urandom_range(1, 60));
    cfg.wdog_qch     = 16'($urandom_range(30, 80));
    cfg.wdog_reset   = 16'($urandom_range(30, 80));
  endtask

  task automatic default_knobs();
    for (int p = 0; p < NUM_QPORTS; p++) begin
      port_answer[p]        = PORT_ACCEPT;
      port_wake_stuck[p]    = 1'b0;
      port_latency_fixed[p] = -1;
      port_wake_fixed[p]    = -1;
    end
    port_latency_max   = $urandom_range(0, 12);
    ack_latency_max    = $urandom_range(1, 12);
    occ_latency_max    = $urandom_range(4, 12);
    occ_takeover_stuck = 1'b0;
    ack_never_rise     = 1'b0;
    ack_never_fall     = 1'b0;
    abort_at           = Never;
    guard_timeout_on   = 1'b1;
    windows_cycles     = $urandom_range(5, 60);
    droop_on           = 1'b0;
    seq_scan_glitch    = 1'b0;
    seq_ignores_deny   = 1'b0;
    guard_force        = '0;
  endtask

  // Reset asserted at a random point inside a cycle, released after an edge
  task automatic pulse_reset();
    #($urandom_range(1, 2 * ClkHalfPeriod - 1));
    rst_n = 1'b0;
    #1;
    if (!(q_reqn == '1 && !clamp_en && !scan_en && !rh_req)) begin
      report_error("outputs not at their reset values during reset");
    end
    if (isol_seq != '0 || isol_occ != '0 || isol_guard != '0) begin
      report_error("status not cleared during reset");
    end
    start_run   = 1'b0;
    guard_force = '0;
    droop_on    = 1'b0;
    wait_cycles($urandom_range(2, 5));
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run_one(input int limit);
    int start_cycle = cycle;
    @(negedge clk);
    start_run = 1'b1;
    @(negedge clk);
    start_run = 1'b0;
    while (seq_state != S_IDLE && cycle - start_cycle < limit) begin
      @(negedge clk);
    end
    if (seq_state != S_IDLE) begin
      report_error($sformatf("run did not end within %0d cycles", limit));
    end
  endtask

  // force_safe at the first cycle that the state machine shows the target
  task automatic force_in_state(input isol_state_e target);
    int start_cycle = cycle;
    bit hit = 0;
    @(negedge clk);
    start_run = 1'b1;
    while (cycle - start_cycle < 2000 && !hit) begin
      @(negedge clk);
      start_run = 1'b0;
      if (isol_state == target) begin
        guard_force.force_safe   = 1'b1;
        guard_force.hold_quiesce = 1'($urandom_range(0, 1));
        hit                      = 1'b1;
      end
    end
    if (!hit) begin
      report_error($sformatf("state %s not reached", target.name()));
    end
    // A short force_safe must still leave the safe state in force until reset
    if ($urandom_range(0, 1) == 1) begin
      wait_cycles($urandom_range(1, 4));
      @(negedge clk);
      guard_force = '0;
    end
    wait_cycles(40);
    if (!(clamp_en && rh_req && !scan_en && q_reqn == '0 && isol_state == ISOL_SAFE)) begin
      report_error($sformatf("force_safe from %s did not hold the safe state", target.name()));
    end
    pulse_reset();
  endtask

  // Scenarios
  isol_state_e stuck_states[4] = '{ISOL_IDLE, ISOL_WAKE, ISOL_CANCEL_DONE, ISOL_EXIT_DONE};
  isol_state_e stuck_state;

  initial begin
    int unsigned seed;
    isol_state_e target;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    debug = $test$plusargs("debug");
    void'($urandom(seed * 7919 + SEED_OFFSET));
    randomize_cfg(1'b0);
    default_knobs();
    guard_force = '0;

    // Entry in the first cycle after reset
    @(negedge clk);
    start_run = 1'b1;
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    if (seq_ctrl.entry !== 1'b1) begin
      report_error("entry not present in the first cycle after reset");
    end
    @(negedge clk);
    start_run = 1'b0;
    @(posedge clk);
    @(posedge clk);
    if (q_reqn != '0) begin
      report_error("entry in the first cycle after reset was not taken");
    end
    while (seq_state != S_IDLE) @(negedge clk);

    // Normal runs, the last ones with scan_en high outside the windows
    scenario = "normal";
    for (int i = 0; i < 6; i++) begin
      default_knobs();
      seq_scan_glitch = (i >= 3);
      run_one(3000);
    end

    // Deny on one port while the others accept
    scenario = "deny";
    for (int i = 0; i < 6; i++) begin
      default_knobs();
      seq_ignores_deny                             = (i % 2 == 1);
      port_answer[$urandom_range(0, NUM_QPORTS-1)] = PORT_DENY;
      run_one(3000);
    end

    // Abort during quiesce with slow ports, and aborts racing the entry
    scenario = "abort";
    for (int i = 0; i < 10; i++) begin
      default_knobs();
      port_latency_max = 20;
      abort_at         = $urandom_range(0, 30);
      run_one(3000);
    end

    // Q-channel timeout exit, guard-driven and by the unit's own bound
    scenario = "qch timeout";
    for (int i = 0; i < 6; i++) begin
      default_knobs();
      port_answer[$urandom_range(0, NUM_QPORTS-1)] = PORT_SILENT;
      guard_timeout_on                             = (i % 2 == 0);
      run_one(3000);
    end

    // A deny and a silent port with the sequencer holding only the cancel
    scenario = "deny and silent";
    if (NUM_QPORTS > 1) begin
      default_knobs();
      port_answer[0]            = PORT_DENY;
      port_answer[NUM_QPORTS-1] = PORT_SILENT;
      guard_timeout_on          = 1'b0;
      run_one(3000);
    end

    // A deny or an abort late in the answer wait with a silent port keeps the
    // bound of the QREQn fall
    scenario = "late deny and silent";
    if (NUM_QPORTS > 1) begin
      for (int i = 0; i < 2; i++) begin
        default_knobs();
        guard_timeout_on          = 1'b0;
        port_answer[NUM_QPORTS-1] = PORT_SILENT;
        if (i == 0) begin
          port_answer[0]        = PORT_DENY;
          port_latency_fixed[0] = int'(cfg.wdog_qch) - 10;
        end else begin
          abort_at = int'(cfg.wdog_qch) - 10;
        end
        run_one(3000);
      end
    end

    // The last accept around the Q-channel timeout after a deny ends in the
    // cancel while in time and in the exit after it
    scenario = "answer at the bound";
    if (NUM_QPORTS > 1) begin
      int cancels_before = count_cancel;
      int exits_before = count_exit;
      for (int i = -8; i <= 4; i++) begin
        default_knobs();
        guard_timeout_on                 = 1'b0;
        port_answer[0]                   = PORT_DENY;
        port_latency_fixed[0]            = 0;
        port_latency_fixed[NUM_QPORTS-1] = int'(cfg.wdog_qch) + i;
        run_one(3000);
      end
      if (count_cancel == cancels_before || count_exit == exits_before) begin
        report_error("answers around the bound did not give both a cancel and an exit");
      end
    end

    // A takeover that never completes, ended by an abort
    scenario = "takeover stuck";
    for (int i = 0; i < 3; i++) begin
      default_knobs();
      occ_takeover_stuck = 1'b1;
      abort_at           = $urandom_range(20, 60);
      run_one(3000);
    end

    // Reset acknowledge that never falls, and a port that never wakes
    scenario = "ack or wake stuck";
    default_knobs();
    ack_never_fall = 1'b1;
    run_one(3000);
    pulse_reset();
    default_knobs();
    port_wake_stuck[NUM_QPORTS-1] = 1'b1;
    run_one(3000);
    pulse_reset();

    // A port still out of run from the last run when the next one starts: a
    // wake or a deny that outlasts the wait bound, so the unit has ended its
    // wake wait or cancel without it. The next run waits for the port, and
    // runs normally once the port is back in run within WDOG_QCH.
    scenario = "late return";
    for (int i = 0; i < 2; i++) begin
      int waits_before;
      default_knobs();
      cfg.wdog_qch                  = 16'd60;
      port_answer[NUM_QPORTS-1]     = (i == 0) ? PORT_ACCEPT : PORT_DENY;
      port_wake_fixed[NUM_QPORTS-1] = 60 + 16 + 40;
      run_one(3000);
      default_knobs();
      waits_before = count_ready_wait;
      run_one(3000);
      if (count_ready_wait != waits_before + 1) begin
        report_error("the run after a late return did not wait for the port");
      end
    end

    // The same port back in run only after WDOG_QCH of the next run: that run
    // ends without a request, by the guard's timeout, by the unit's own bound
    // or by an abort, and a later run goes ahead once the port is back
    scenario = "late return past the bound";
    for (int i = 0; i < 3; i++) begin
      int unrequested_before;
      int runs;
      bit requested;
      default_knobs();
      cfg.wdog_qch                  = 16'd60;
      port_answer[NUM_QPORTS-1]     = (i == 1) ? PORT_DENY : PORT_ACCEPT;
      port_wake_fixed[NUM_QPORTS-1] = 60 + 16 + 60 + 200;
      run_one(3000);
      unrequested_before = count_unrequested;
      runs               = 0;
      requested          = 1'b0;
      while (!requested && runs < 8) begin
        int unrequested_now;
        unrequested_now = count_unrequested;
        default_knobs();
        guard_timeout_on = (i != 2);
        abort_at         = (i == 2 && runs == 0) ? 10 : Never;
        run_one(3000);
        requested = count_unrequested == unrequested_now;
        runs++;
      end
      if (count_unrequested == unrequested_before || !requested) begin
        report_error($sformatf(
                     "a late return gave %0d runs without a request in %0d runs",
                     count_unrequested - unrequested_before,
                     runs
                     ));
      end
    end

    // Reset acknowledge that never rises leaves the partition safe
    scenario = "ack never rises";
    default_knobs();
    ack_never_rise = 1'b1;
    @(negedge clk);
    start_run = 1'b1;
    @(negedge clk);
    start_run = 1'b0;
    wait_cycles(600);
    if (!(clamp_en && rh_req && q_reqn == '0 && !scan_en && isol_guard.ack_wait)) begin
      report_error("missing rh_ack left the safe state");
    end
    pulse_reset();

    // hold_quiesce keeps QREQn low through the wake
    scenario = "hold_quiesce";
    default_knobs();
    @(negedge clk);
    start_run = 1'b1;
    @(negedge clk);
    start_run = 1'b0;
    wait (seq_state == S_EXIT);
    guard_force.hold_quiesce = 1'b1;
    while (seq_state != S_IDLE) @(negedge clk);
    if (c_req_rise != Never) begin
      report_error("QREQn rose under hold_quiesce");
    end
    pulse_reset();

    // force_safe from every state
    scenario = "force_safe";
    for (int s = 0; s < $bits(isol_state_e); s++) begin
      default_knobs();
      target = isol_state_e'(1 << s);
      if (target inside {ISOL_CANCEL_WAIT, ISOL_CANCEL_RUN, ISOL_CANCEL_DONE}) begin
        port_answer[0] = PORT_DENY;
        if (NUM_QPORTS > 1) begin
          port_latency_max = 10;
        end
      end
      if (target == ISOL_SAFE) begin
        @(negedge clk);
        guard_force.force_safe = 1'b1;
        wait_cycles(2);
      end
      force_in_state(target);
    end

    // force_safe with the state machine stuck, through the direct path only
    scenario = "stuck state";
    foreach (stuck_states[k]) begin
      default_knobs();
      @(negedge clk);
      start_run = 1'b1;
      wait_cycles($urandom_range(1, 30));
      @(negedge clk);
      start_run   = 1'b0;
      run_open    = 1'b0;
      stuck_state = stuck_states[k];
      force u_isol.state_q = stuck_state;
      force u_isol.state_d = stuck_state;
      guard_force.force_safe = 1'b1;
      @(posedge clk);
      @(negedge clk);
      if (!(clamp_en && rh_req && !scan_en && q_reqn == '0)) begin
        report_error($sformatf("force_safe with the state stuck at %s", stuck_state.name()));
      end
      release u_isol.state_q;
      release u_isol.state_d;
      pulse_reset();
    end

    // Droop pause with resume delay, pause limit, manufacturing abort
    scenario = "droop";
    for (int i = 0; i < 8; i++) begin
      default_knobs();
      randomize_cfg(1'b0);
      cfg.droop_limit = 16'(i < 4 ? 1000 : $urandom_range(5, 30));
      windows_cycles  = 400;
      droop_on        = 1'b1;
      droop_period    = 40;
      droop_high_max  = 12;
      run_one(5000);
    end
    for (int i = 0; i < 3; i++) begin
      default_knobs();
      randomize_cfg(1'b1);
      windows_cycles = 200;
      droop_on       = 1'b1;
      run_one(5000);
    end
    randomize_cfg(1'b0);

    // Reset in mid-sequence, then an entry in the first cycle after it
    scenario = "mid reset";
    for (int i = 0; i < 12; i++) begin
      default_knobs();
      port_answer[0] = port_answer_e'($urandom_range(0, 2));
      @(negedge clk);
      start_run = 1'b1;
      wait_cycles($urandom_range(1, 60));
      pulse_reset();
      start_run = 1'b1;
      @(posedge clk);
      @(negedge clk);
      start_run = 1'b0;
      @(posedge clk);
      @(posedge clk);
      if (q_reqn != '0) begin
        report_error("entry right after reset was not taken");
      end
      while (seq_state != S_IDLE) @(negedge clk);
    end

    // Random runs
    scenario = "random";
    for (int i = 0; i < RandomRuns; i++) begin
      default_knobs();
      randomize_cfg($urandom_range(0, 4) == 0);
      for (int p = 0; p < NUM_QPORTS; p++) begin
        port_answer[p] = port_answer_e'($urandom_range(0, 9) < 8 ? 0 : $urandom_range(1, 2));
      end
      if ($urandom_range(0, 3) == 0) begin
        abort_at = $urandom_range(0, 80);
      end
      guard_timeout_on                                 = ($urandom_range(0, 3) != 0);
      droop_on                                         = ($urandom_range(0, 2) == 0);
      seq_scan_glitch                                  = ($urandom_range(0, 3) == 0);
      seq_ignores_deny                                 = ($urandom_range(0, 3) == 0);
      ack_never_fall                                   = ($urandom_range(0, 15) == 0);
      port_wake_stuck[$urandom_range(0, NUM_QPORTS-1)] = ($urandom_range(0, 15) == 0);
      if ($urandom_range(0, 7) == 0) begin
        port_wake_fixed[$urandom_range(0, NUM_QPORTS-1)] =
            $urandom_range(int'(cfg.wdog_qch), 4 * int'(cfg.wdog_qch));
      end
      if (debug) begin
        $display("env%0d run %0d at %0d: answers %p stuck %p abort %0d guard %0b", NUM_QPORTS, i,
                 cycle, port_answer, port_wake_stuck, abort_at, guard_timeout_on);
      end
      run_one(5000);
      if (ack_never_fall || port_wake_stuck.or()) begin
        pulse_reset();
      end
    end

    $display("env %0d ports: %0d runs, %0d exits (%0d without takeover), %0d cancels", NUM_QPORTS,
             run_count, count_exit, count_timeout_exit, count_cancel);
    $display("env %0d ports: %0d pause cycles, %0d droop aborts, %0d errors", NUM_QPORTS,
             count_pause, count_droop_abort, error_count);
    $display("env %0d ports: %0d runs waited for a port, %0d ended without a request", NUM_QPORTS,
             count_ready_wait, count_unrequested);
    finished = 1'b1;
  end

endmodule
/* verilator lint_on BLKSEQ */
