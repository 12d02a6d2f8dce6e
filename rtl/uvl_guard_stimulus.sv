// Low-toggle selection and capture-train checks
//
// We rebuild the low-toggle selection of every load window from our own
// selector, seeded from our own interval count at each record commit and
// stepped at each window start, and compare it with the hold groups that the
// ring generator receives at every step. Each capture train's pulses are
// counted per domain and checked, with the gap between the two domains' first
// pulses, against the setting committed when the train started. Both expected
// settings are kept complemented, and both errors hold until rst_n.
module uvl_guard_stimulus
  import uvl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Shared bundles, only some fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t         access_unit_cfg,
    input seq_guard_t   seq_guard_events,
    input seq_prpg_t    seq_prpg_ctrl,
    input record_head_t store_guard_record,
    input occ_guard_t   occ_guard_events,
    /* verilator lint_on UNUSEDSIGNAL */

    // Own counts
    input logic                   count_bist_q,
    input logic [SHIFT_LEN_W-1:0] count_shift_len_q,
    input logic [    PATTERN_W:0] count_patterns_q,
    input logic [ INTERVAL_W-1:0] count_interval,

    // Run state from the log
    input logic log_run_start,
    input logic log_in_run,
    input logic log_exit_run_q,
    input logic log_stop_q,

    output logic stimulus_toggle_error_q,
    output logic stimulus_toggle_error_inv_q,
    output logic stimulus_train_error_q,
    output logic stimulus_train_error_inv_q
);

  localparam int unsigned SHARE_W = 3;
  localparam int unsigned PULSE_COUNT_W = 3;
  localparam int unsigned OFFSET_W = 5;

  // Registered inputs
  logic                            toggle_step_q1;
  logic     [NUM_CHAIN_GROUPS-1:0] toggle_hold_q1;
  logic                            toggle_window_start_q1;
  logic                            toggle_load_commit_q1;
  logic     [         SHARE_W-1:0] toggle_share_q1;
  logic                            toggle_reseed_step_q1;
  logic                            train_start_q1;
  logic                            train_pulse_a_q1;
  logic                            train_pulse_b_q1;
  logic                            train_shift_q1;
  cap_cfg_t                        train_record_q1;

  // A top-up interval holds no group, whatever its LOW_TOGGLE field says
  logic     [         SHARE_W-1:0] toggle_share_record;

  assign toggle_share_record = (store_guard_record.topup.det_patterns != '0)
                             ? '0 : store_guard_record.low_toggle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      toggle_step_q1         <= 1'b0;
      toggle_hold_q1         <= '0;
      toggle_window_start_q1 <= 1'b0;
      toggle_load_commit_q1  <= 1'b0;
      toggle_share_q1        <= '0;
      toggle_reseed_step_q1  <= 1'b0;
      train_start_q1         <= 1'b0;
      train_pulse_a_q1       <= 1'b0;
      train_pulse_b_q1       <= 1'b0;
      train_shift_q1         <= 1'b0;
      train_record_q1        <= '0;
    end else begin
      toggle_step_q1         <= seq_prpg_ctrl.step;
      toggle_hold_q1         <= seq_prpg_ctrl.hold_groups;
      toggle_window_start_q1 <= seq_guard_events.window_start;
      toggle_load_commit_q1  <= seq_guard_events.load_commit;
      toggle_share_q1        <= toggle_share_record;
      toggle_reseed_step_q1  <= toggle_load_commit_q1;
      train_start_q1         <= occ_guard_events.capture_start;
      train_pulse_a_q1       <= occ_guard_events.capture_pulse_a;
      train_pulse_b_q1       <= occ_guard_events.capture_pulse_b;
      train_shift_q1         <= occ_guard_events.shift_pulse;
      train_record_q1        <= store_guard_record.capture;
    end
  end

  // Own selector and share
  // The ring steps once right after a reseed, one cycle after the commit, and
  // that step is never held. Every other step of a load window is held except
  // the window's last one.
  logic [   TOGGLE_W-1:0] toggle_selector_inv_q;
  logic [    SHARE_W-1:0] toggle_share_inv_q;
  logic [    PATTERN_W:0] toggle_pattern_q;
  logic                   toggle_load_window_q;
  logic [SHIFT_LEN_W-1:0] toggle_step_count_q;
  logic [SHIFT_LEN_W-1:0] toggle_last_step_q;
  logic [   TOGGLE_W-1:0] toggle_selector;
  logic [   TOGGLE_W-1:0] toggle_selector_next;
  logic [    PATTERN_W:0] toggle_pattern_next;
  logic                   toggle_slot_step;

  assign toggle_selector  = ~toggle_selector_inv_q;
  assign toggle_slot_step = toggle_step_q1 & !toggle_reseed_step_q1;

  always_comb begin
    if (toggle_load_commit_q1) begin
      toggle_selector_next = TOGGLE_SEED_BASE | TOGGLE_W'(count_interval);
      toggle_pattern_next  = '0;
    end else begin
      toggle_selector_next = {toggle_selector[TOGGLE_W-2:0], 1'b0}
                           ^ (toggle_selector[TOGGLE_W-1] ? TOGGLE_POLY : '0);
      toggle_pattern_next = toggle_pattern_q
                          + (PATTERN_W + 1)'(toggle_pattern_q != count_patterns_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      toggle_selector_inv_q <= '1;
      toggle_share_inv_q    <= '1;
      toggle_pattern_q      <= '0;
      toggle_load_window_q  <= 1'b0;
    end else if (log_run_start) begin
      toggle_selector_inv_q <= '1;
      toggle_share_inv_q    <= '1;
      toggle_pattern_q      <= '0;
      toggle_load_window_q  <= 1'b0;
    end else if (toggle_window_start_q1) begin
      toggle_selector_inv_q <= ~toggle_selector_next;
      toggle_pattern_q      <= toggle_pattern_next;
      toggle_load_window_q  <= toggle_pattern_next < count_patterns_q;
      if (toggle_load_commit_q1) begin
        toggle_share_inv_q <= ~toggle_share_q1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      toggle_step_count_q <= '0;
    end else if (log_run_start || toggle_window_start_q1) begin
      toggle_step_count_q <= '0;
    end else if (toggle_slot_step && toggle_step_count_q != '1) begin
      toggle_step_count_q <= toggle_step_count_q + 1'b1;
    end
  end

  // Held groups of the window, n consecutive groups from the start group
  logic [NUM_CHAIN_GROUPS-1:0] toggle_selection;
  logic [NUM_CHAIN_GROUPS-1:0] toggle_selection_inv_q;

  always_comb begin
    logic [NUM_CHAIN_GROUPS-1:0] run;
    logic [         GROUP_W-1:0] start;
    run              = NUM_CHAIN_GROUPS'((1 << ~toggle_share_inv_q) - 1);
    start            = toggle_selector[GROUP_W-1:0];
    toggle_selection = (run << start) | (run >> (NUM_CHAIN_GROUPS - 32'(start)));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      toggle_selection_inv_q <= '1;
      toggle_last_step_q     <= '0;
    end else begin
      toggle_selection_inv_q <= ~toggle_selection;
      toggle_last_step_q     <= count_shift_len_q - 1'b1;
    end
  end

  // Hold compare
  logic                        toggle_held;
  logic [NUM_CHAIN_GROUPS-1:0] toggle_expected;
  logic                        toggle_mismatch;

  assign toggle_held = toggle_slot_step & count_bist_q & toggle_load_window_q
                     & (toggle_step_count_q < toggle_last_step_q);
  assign toggle_expected = toggle_held ? ~toggle_selection_inv_q : '0;
  assign toggle_mismatch = toggle_step_q1 & (toggle_hold_q1 != toggle_expected);

  // Committed capture setting
  // A BIST run takes the record's setting at each record commit, as the
  // sequencer does at the same window, and a manufacturing run the CAPTURE
  // register. Each train keeps the setting that was in force at its start,
  // because the next interval's commit comes before the train is checked.
  cap_cfg_t train_committed_inv_q;
  cap_cfg_t train_setting_inv_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_committed_inv_q <= '1;
    end else if (!count_bist_q) begin
      train_committed_inv_q <= ~access_unit_cfg.capture;
    end else if (toggle_load_commit_q1) begin
      train_committed_inv_q <= ~train_record_q1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_setting_inv_q <= '1;
    end else if (train_start_q1) begin
      train_setting_inv_q <= train_committed_inv_q;
    end
  end

  // Pulses per domain and the offset of each domain's first pulse
  logic                     train_open_q;
  logic [PULSE_COUNT_W-1:0] train_count_a_q;
  logic [PULSE_COUNT_W-1:0] train_count_b_q;
  logic [     OFFSET_W-1:0] train_offset_q;
  logic [     OFFSET_W-1:0] train_first_a_q;
  logic [     OFFSET_W-1:0] train_first_b_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_open_q    <= 1'b0;
      train_count_a_q <= '0;
      train_count_b_q <= '0;
      train_offset_q  <= '0;
      train_first_a_q <= '0;
      train_first_b_q <= '0;
    end else if (log_run_start) begin
      train_open_q    <= 1'b0;
      train_count_a_q <= '0;
      train_count_b_q <= '0;
      train_offset_q  <= '0;
      train_first_a_q <= '0;
      train_first_b_q <= '0;
    end else if (train_start_q1) begin
      train_open_q    <= 1'b1;
      train_count_a_q <= '0;
      train_count_b_q <= '0;
      train_offset_q  <= '0;
    end else if (train_open_q) begin
      if (train_offset_q != '1) begin
        train_offset_q <= train_offset_q + 1'b1;
      end
      if (train_pulse_a_q1 && train_count_a_q != '1) begin
        train_count_a_q <= train_count_a_q + 1'b1;
      end
      if (train_pulse_b_q1 && train_count_b_q != '1) begin
        train_count_b_q <= train_count_b_q + 1'b1;
      end
      if (train_pulse_a_q1 && train_count_a_q == '0) begin
        train_first_a_q <= train_offset_q;
      end
      if (train_pulse_b_q1 && train_count_b_q == '0) begin
        train_first_b_q <= train_offset_q;
      end
      if (train_shift_q1) begin
        train_open_q <= 1'b0;
      end
    end
  end

  // Train compare
  // A train is checked at the first shift pulse or capture start after it,
  // which comes only once every pulse of a complete train has been counted.
  // A train cut short by an abort, a droop or the exit is never followed by
  // either in the same run, and the next run's start drops it. B pulses sit
  // on B edges, so an A-first train may start B one edge past the stagger.
  cap_cfg_t                train_setting;
  logic     [OFFSET_W-1:0] train_gap;
  logic     [OFFSET_W-1:0] train_stagger;
  logic                    train_check;
  logic                    train_bad;
  logic                    train_mismatch;

  assign train_setting = ~train_setting_inv_q;
  assign train_gap = train_setting.b_first ? train_first_a_q - train_first_b_q
                                           : train_first_b_q - train_first_a_q;
  assign train_stagger = OFFSET_W'(train_setting.stagger);
  assign train_check = train_open_q & (train_shift_q1 | train_start_q1)
                     & log_in_run & !log_exit_run_q & !log_stop_q;
  assign train_bad = (train_count_a_q != PULSE_COUNT_W'(train_setting.pulses_a_m1) + 1'b1)
                   | (train_count_b_q != PULSE_COUNT_W'(train_setting.pulses_b_m1) + 1'b1)
                   | ((train_gap != train_stagger)
                      & (train_setting.b_first | (train_gap != train_stagger + 1'b1)));

  assign train_mismatch = train_check & train_bad;

  // Registered compares, sticky and kept true and complemented
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stimulus_toggle_error_q     <= 1'b0;
      stimulus_toggle_error_inv_q <= 1'b1;
      stimulus_train_error_q      <= 1'b0;
      stimulus_train_error_inv_q  <= 1'b1;
    end else begin
      stimulus_toggle_error_q     <= stimulus_toggle_error_q | toggle_mismatch;
      stimulus_toggle_error_inv_q <= stimulus_toggle_error_inv_q & !toggle_mismatch;
      stimulus_train_error_q      <= stimulus_train_error_q | train_mismatch;
      stimulus_train_error_inv_q  <= stimulus_train_error_inv_q & !train_mismatch;
    end
  end

endmodule
