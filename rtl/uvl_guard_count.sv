// Own counts of shifts, captures, intervals and record indices
//
// We count what the clock controller and the sequencer actually did and test
// it against the run length taken from the complemented configuration copy,
// never from the true copy, so one stuck configuration bit cannot agree with
// itself. The interval index of every committed record is tested against our
// own interval count, which a retry sets back to the retried interval.
module uvl_guard_count
  import uvl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Shared bundles, only some fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t          access_unit_cfg,
    input cfg_len_t      access_guard_cfg_inv,
    input seq_guard_t    seq_guard_events,
    input seq_prpg_t     seq_prpg_ctrl,
    input record_head_t  store_guard_record,
    input occ_guard_t    occ_guard_events,
    /* verilator lint_on UNUSEDSIGNAL */
    input decomp_prpg_t  decomp_prpg_inject,
    input decomp_guard_t decomp_guard_stream,

    // Run state from the log
    input logic                  log_run_start,
    input logic                  log_in_run,
    input logic                  log_run_end,
    input logic                  log_exit_run_q,
    input logic                  log_stop_q,
    input logic                  log_retry_q,
    input logic [INTERVAL_W-1:0] log_retry_interval_q,

    // First compare stage
    input logic                  compare_valid_q1,
    input logic [INTERVAL_W-1:0] compare_interval_q1,

    output logic count_error_q,
    output logic count_index_error_q,
    output logic count_config_error_q,
    output logic count_error_inv_q,
    output logic count_index_error_inv_q,
    output logic count_config_error_inv_q,
    output logic count_toggle_error_q,
    output logic count_toggle_error_inv_q,
    output logic count_train_error_q,
    output logic count_train_error_inv_q,
    output logic count_stream_parity_error_q,
    output logic count_stream_parity_error_inv_q,
    output logic count_stream_length_error_q,
    output logic count_stream_length_error_inv_q,
    output logic count_flush_seen_q,
    output logic count_retry_wait_q,
    output logic count_retry_pending_q,
    output logic count_tp_commit_edge
);

  localparam int unsigned INTERVAL_COUNT_W = INTERVAL_W + 1;
  localparam int unsigned PATTERN_COUNT_W = PATTERN_W + 1;
  localparam int unsigned RETRY_COUNT_W = INTERVAL_COUNT_W + RETRY_W;

  // Expected lengths from the complemented copy
  logic [     SHIFT_LEN_W-1:0] count_shift_len_q;
  logic [ PATTERN_COUNT_W-1:0] count_patterns_q;
  logic [INTERVAL_COUNT_W-1:0] count_intervals_q;
  logic                        count_bist_q;

  // Registered events
  logic                        count_shift_pulse_q;
  logic                        count_capture_start_q;
  logic                        count_load_commit_q;
  logic                        count_flush_done_q;
  logic                        count_retry_start_q;
  logic [      INTERVAL_W-1:0] count_record_index_q;

  // Counters
  logic [     SHIFT_LEN_W-1:0] count_shifts_q;
  logic [ PATTERN_COUNT_W-1:0] count_captures_q;
  logic [INTERVAL_COUNT_W-1:0] count_commits_q;
  logic [INTERVAL_COUNT_W-1:0] count_compares_q;
  logic                        count_skip_commit_q;
  logic [   RETRY_COUNT_W-1:0] count_retries_q;
  logic [   RETRY_COUNT_W-1:0] count_retry_bound;

  // Checks
  logic                        count_checking;
  logic                        count_shift_bad;
  logic                        count_capture_bad;
  logic                        count_window_error;
  logic                        count_overrun_error;
  logic                        count_commit_error;
  logic                        count_flush_error;
  logic                        count_compare_error;
  logic                        count_end_error;
  logic                        count_index_bad;
  logic                        count_mfg_wrap;
  logic                        count_mfg_pattern_bad;
  logic                        count_config_bad;
  logic                        count_retry_bad;
  logic                        count_any_error;

  // Configuration pair and lengths
  assign count_config_bad = (access_guard_cfg_inv ^ access_unit_cfg.len) != '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_config_error_q     <= 1'b0;
      count_config_error_inv_q <= 1'b1;
      count_shift_len_q        <= '0;
      count_patterns_q         <= '0;
      count_intervals_q        <= '0;
      count_bist_q             <= 1'b1;
    end else begin
      count_config_error_q     <= count_config_bad;
      count_config_error_inv_q <= !count_config_bad;
      count_shift_len_q        <= ~access_guard_cfg_inv.shift_len;
      count_patterns_q         <= {1'b0, ~access_guard_cfg_inv.pattern_last} + 1'b1;
      count_intervals_q        <= {1'b0, ~access_guard_cfg_inv.interval_last} + 1'b1;
      // The complemented copy holds MODE_MFG in a BIST run
      count_bist_q             <= access_guard_cfg_inv.mode == MODE_MFG;
    end
  end

  // Event registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_shift_pulse_q   <= 1'b0;
      count_capture_start_q <= 1'b0;
      count_load_commit_q   <= 1'b0;
      count_flush_done_q    <= 1'b0;
      count_retry_start_q   <= 1'b0;
    end else begin
      count_shift_pulse_q   <= occ_guard_events.shift_pulse;
      count_capture_start_q <= occ_guard_events.capture_start;
      count_load_commit_q   <= seq_guard_events.load_commit;
      count_flush_done_q    <= seq_guard_events.flush_done;
      count_retry_start_q   <= seq_guard_events.retry_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_record_index_q <= '0;
    end else if (seq_guard_events.load_commit) begin
      count_record_index_q <= store_guard_record.index;
    end
  end

  // Retry in flight
  // The sequencer takes a retry at its next slot boundary, so a window and
  // even a record commit of the abandoned flow can still arrive after we
  // ordered it. Counts are set back when the sequencer reports the retry
  // start, and nothing is checked in between.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_retry_wait_q <= 1'b0;
    end else if (log_run_start || count_retry_start_q) begin
      count_retry_wait_q <= 1'b0;
    end else if (log_retry_q) begin
      count_retry_wait_q <= 1'b1;
    end
  end

  // A window cut short by an exit, a stop or a retry is not checked
  assign count_checking    = log_in_run & !log_exit_run_q & !log_stop_q & !count_retry_wait_q;

  assign count_shift_bad   = count_shifts_q != count_shift_len_q;
  assign count_capture_bad = count_captures_q != count_patterns_q;

  // Shifts per window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_shifts_q <= '0;
    end else if (log_run_start || count_capture_start_q
                 || (count_load_commit_q && count_retry_pending_q)) begin
      count_shifts_q <= '0;
    end else if (count_shift_pulse_q && count_shifts_q != '1) begin
      count_shifts_q <= count_shifts_q + 1'b1;
    end
  end

  // Captures per interval
  // A manufacturing run commits no records, so its captures wrap at P and
  // every wrap counts as one interval.
  assign count_mfg_wrap = !count_bist_q & count_capture_start_q
                        & ((count_captures_q + 1'b1) == count_patterns_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_captures_q <= '0;
    end else if (log_run_start || count_load_commit_q || count_mfg_wrap) begin
      count_captures_q <= '0;
    end else if (count_capture_start_q && count_captures_q != '1) begin
      count_captures_q <= count_captures_q + 1'b1;
    end
  end

  // Record commits and their index
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_commits_q <= '0;
    end else if (log_run_start) begin
      count_commits_q <= '0;
    end else if (count_retry_start_q) begin
      count_commits_q <= {1'b0, log_retry_interval_q};
    end else if ((count_load_commit_q || count_mfg_wrap) && count_commits_q != '1) begin
      count_commits_q <= count_commits_q + 1'b1;
    end
  end

  // The first commit of a run and of a retry has no full interval before it.
  // Until the retry's first commit the windows of the abandoned flow can still
  // end in a compare, which with one-shift windows of one pattern arrives
  // after the retry start, so compares are not counted until then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_skip_commit_q   <= 1'b1;
      count_retry_pending_q <= 1'b0;
    end else if (log_run_start) begin
      count_skip_commit_q   <= 1'b1;
      count_retry_pending_q <= 1'b0;
    end else if (count_retry_start_q) begin
      count_skip_commit_q   <= 1'b1;
      count_retry_pending_q <= 1'b1;
    end else if (count_load_commit_q) begin
      count_skip_commit_q   <= 1'b0;
      count_retry_pending_q <= 1'b0;
    end
  end

  // Compared intervals
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_compares_q <= '0;
    end else if (log_run_start) begin
      count_compares_q <= '0;
    end else if (count_retry_start_q) begin
      count_compares_q <= {1'b0, log_retry_interval_q};
    end else if (compare_valid_q1 && !count_retry_wait_q && !count_retry_pending_q
                 && count_compares_q != '1) begin
      count_compares_q <= count_compares_q + 1'b1;
    end
  end

  // Retry orders of the run
  // An interval takes at most RETRY_LIMIT retries and one diagnostic re-run,
  // at most 2^RETRY_W orders, so a lost retry count cannot loop forever.
  assign count_retry_bound = {count_intervals_q, {RETRY_W{1'b0}}};
  assign count_retry_bad   = log_in_run & log_retry_q & (count_retries_q == count_retry_bound);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_retries_q <= '0;
    end else if (log_run_start) begin
      count_retries_q <= '0;
    end else if (log_retry_q && count_retries_q != count_retry_bound) begin
      count_retries_q <= count_retries_q + 1'b1;
    end
  end

  // Flush seen, cleared when a retry reopens the run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_flush_seen_q <= 1'b0;
    end else if (log_run_start || count_retry_start_q) begin
      count_flush_seen_q <= 1'b0;
    end else if (seq_guard_events.flush_done && log_in_run) begin
      count_flush_seen_q <= 1'b1;
    end
  end

  // Retry orders of one interval
  // A lost retry count in the log lets one interval be retried until the run
  // bound above, which at full size is 64 attempts with the partition clamped.
  // We count the orders of the interval here on our own and allow RETRY_LIMIT
  // plus the re-run of DIAG_EN. Its orders always come back to back, because
  // no retry goes back to an earlier interval.
  localparam int unsigned ORDER_COUNT_W = RETRY_W + 1;

  logic [   INTERVAL_W-1:0] count_order_interval_q;
  logic [ORDER_COUNT_W-1:0] count_interval_orders_q;
  logic [ORDER_COUNT_W-1:0] count_interval_orders;
  logic [ORDER_COUNT_W-1:0] count_order_limit;
  logic                     count_interval_retry_bad;

  assign count_interval_orders = (log_retry_interval_q == count_order_interval_q)
                               ? count_interval_orders_q : '0;
  assign count_order_limit = ORDER_COUNT_W'(access_unit_cfg.retry_limit)
                           + ORDER_COUNT_W'(access_unit_cfg.diag_enable);
  assign count_interval_retry_bad = log_in_run & log_retry_q
                                  & (count_interval_orders == count_order_limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_order_interval_q  <= '0;
      count_interval_orders_q <= '0;
    end else if (log_run_start) begin
      count_order_interval_q  <= '0;
      count_interval_orders_q <= '0;
    end else if (log_retry_q && count_interval_orders != '1) begin
      count_order_interval_q  <= log_retry_interval_q;
      count_interval_orders_q <= count_interval_orders + 1'b1;
    end
  end

  // Count checks
  assign count_window_error = count_checking & count_capture_start_q & count_shift_bad;

  // A window, interval or run that goes on past its length is caught at the
  // first shift, capture or wrap too many. The checks at the capture, commit
  // and flush would never come if the sequencer's counters stopped short of
  // their last value, and every shift keeps the progress watchdog quiet.
  assign count_overrun_error = count_checking
                             & ((count_shift_pulse_q & (count_shifts_q == count_shift_len_q))
                                | (count_bist_q & count_capture_start_q
                                   & (count_captures_q == count_patterns_q))
                                | (count_mfg_wrap & (count_commits_q == count_intervals_q)));
  assign count_commit_error  = count_checking & count_load_commit_q & !count_skip_commit_q
                             & count_capture_bad;
  // A manufacturing run has no records and no compares. Its flush must come
  // after exactly I*P captures, which leaves I wraps and no capture over.
  assign count_mfg_pattern_bad = (count_captures_q != '0) | (count_commits_q != count_intervals_q);
  assign count_flush_error   = count_checking & count_flush_done_q
                             & (count_shift_bad
                                | (count_bist_q ? count_capture_bad : count_mfg_pattern_bad));
  assign count_compare_error = log_in_run & count_bist_q & compare_valid_q1
                             & !count_retry_wait_q & !count_retry_pending_q
                             & ({1'b0, compare_interval_q1} != count_compares_q);
  assign count_end_error     = log_run_end & !log_exit_run_q & !log_stop_q
                             & (!count_flush_seen_q | count_retry_wait_q
                                | (count_bist_q & (count_compares_q != count_intervals_q))
                                | (count_bist_q & (count_commits_q != count_intervals_q)));

  // Index check
  assign count_index_bad = log_in_run & count_load_commit_q & !count_retry_wait_q
                         & ({1'b0, count_record_index_q} != count_commits_q);

  assign count_any_error = count_window_error | count_commit_error | count_flush_error
                         | count_compare_error | count_end_error | count_retry_bad
                         | count_interval_retry_bad | count_overrun_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_error_q           <= 1'b0;
      count_index_error_q     <= 1'b0;
      count_error_inv_q       <= 1'b1;
      count_index_error_inv_q <= 1'b1;
    end else begin
      count_error_q           <= count_any_error;
      count_index_error_q     <= count_index_bad;
      count_error_inv_q       <= !count_any_error;
      count_index_error_inv_q <= !count_index_bad;
    end
  end

  // Commit edges of the test-point word
  // The edge is the registered shift pulse of an interval's first window,
  // counted from capture starts and the complemented copy, or of a retry from
  // our own order. The sequencer's retry start is taken only while that order
  // is open, because the abandoned window's slot in flight can still shift.
  logic [ PATTERN_COUNT_W-1:0] count_tp_window_q;
  logic [INTERVAL_COUNT_W-1:0] count_tp_interval_q;
  logic                        count_tp_first_q;
  logic                        count_tp_retry_q;
  logic                        count_tp_retry_taken_q;
  logic                        count_tp_retry_commit;
  logic                        count_tp_window_last;

  assign count_tp_retry_commit = count_tp_retry_q & count_tp_retry_taken_q;
  assign count_tp_window_last  = (count_tp_window_q + 1'b1) == count_patterns_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_tp_window_q      <= '0;
      count_tp_interval_q    <= '0;
      count_tp_first_q       <= 1'b0;
      count_tp_retry_q       <= 1'b0;
      count_tp_retry_taken_q <= 1'b0;
    end else if (log_run_start) begin
      count_tp_window_q      <= '0;
      count_tp_interval_q    <= '0;
      count_tp_first_q       <= 1'b1;
      count_tp_retry_q       <= 1'b0;
      count_tp_retry_taken_q <= 1'b0;
    end else begin
      if (log_retry_q) begin
        count_tp_retry_q       <= 1'b1;
        count_tp_retry_taken_q <= 1'b0;
      end else if (count_shift_pulse_q && count_tp_retry_commit) begin
        count_tp_retry_q       <= 1'b0;
        count_tp_retry_taken_q <= 1'b0;
      end else if (count_retry_start_q && count_tp_retry_q) begin
        count_tp_retry_taken_q <= 1'b1;
      end
      if (count_shift_pulse_q) begin
        count_tp_first_q <= 1'b0;
        if (count_tp_retry_commit) begin
          count_tp_window_q   <= '0;
          count_tp_interval_q <= {1'b0, log_retry_interval_q};
        end
      end else if (count_capture_start_q) begin
        count_tp_first_q <= 1'b1;
        if (count_tp_window_last) begin
          count_tp_window_q <= '0;
          if (count_tp_interval_q != '1) begin
            count_tp_interval_q <= count_tp_interval_q + 1'b1;
          end
        end else if (count_tp_window_q != '1) begin
          count_tp_window_q <= count_tp_window_q + 1'b1;
        end
      end
    end
  end

  assign count_tp_commit_edge = count_shift_pulse_q
                              & (count_tp_retry_commit
                                 | (count_tp_first_q & (count_tp_window_q == '0)
                                    & (count_tp_interval_q < count_intervals_q)));

  // Top-up copy of the committed record
  // D, C and STREAM_LEN are taken with the record index at each commit, and a
  // run starts pseudo-random.
  logic [  TOPUP_D_W-1:0] count_det_patterns_q;
  logic [  TOPUP_D_W-1:0] count_det_last_q;
  logic [  TOPUP_C_W-1:0] count_channels_q;
  logic [TOPUP_LEN_W-1:0] count_stream_len_q;
  logic                   count_topup_q;
  logic [SHIFT_LEN_W-1:0] count_shift_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_det_patterns_q <= '0;
      count_det_last_q     <= '0;
      count_channels_q     <= '0;
      count_stream_len_q   <= '0;
      count_topup_q        <= 1'b0;
    end else if (log_run_start) begin
      count_det_patterns_q <= '0;
      count_det_last_q     <= '0;
      count_channels_q     <= '0;
      count_stream_len_q   <= '0;
      count_topup_q        <= 1'b0;
    end else if (seq_guard_events.load_commit) begin
      count_det_patterns_q <= store_guard_record.topup.det_patterns;
      count_det_last_q     <= store_guard_record.topup.det_patterns - 1'b1;
      count_channels_q     <= store_guard_record.topup.channels;
      count_stream_len_q   <= store_guard_record.topup.stream_len;
      count_topup_q        <= store_guard_record.topup.det_patterns != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_shift_last_q <= '0;
    end else begin
      count_shift_last_q <= count_shift_len_q - 1'b1;
    end
  end

  // Deterministic slots by our own count
  // The slot that shifts next is pattern count_captures_q at shift
  // count_shifts_q, or the next pattern's shift 0 once the window has had
  // its L shifts. Take a slot decided at cycle t. Its ring step, which
  // carries the injection for the slot after it, is in cycle t+5, and our
  // shift count has taken its shift pulse from t+5 on. A window's first
  // injection is the step after the reseed, in cycle t+2 of its first slot,
  // and the commit has cleared our pattern count from t+3 on. The
  // registered view below, read two cycles after an injection, therefore
  // always shows the slot that the injection prepares. The shift strobes are
  // one cycle behind our count's shift pulse, in cycle t+5, where the
  // injection for that shift (t+1, or t+2 after a reseed) is registered and
  // the next one (t+5) is not. At the strobe of the last shift of window D-1
  // the stream's last word, injected at the latest in t+2, has been counted.
  logic [PATTERN_COUNT_W-1:0] count_det_patterns;
  logic [PATTERN_COUNT_W-1:0] count_det_last;
  logic                       count_window_done;
  logic                       count_slot_det;
  logic                       count_next_det;
  logic                       count_stream_next_det_q;
  logic                       count_stream_shift_q;
  logic                       count_stream_shift_det_q;
  logic                       count_stream_end_q;

  assign count_det_patterns = PATTERN_COUNT_W'(count_det_patterns_q);
  assign count_det_last = PATTERN_COUNT_W'(count_det_last_q);
  assign count_window_done = count_shifts_q == count_shift_len_q;
  assign count_slot_det = count_topup_q & (count_captures_q < count_det_patterns);
  assign count_next_det     = count_topup_q
                            & (count_window_done ? (count_captures_q < count_det_last)
                                                 : (count_captures_q < count_det_patterns));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_stream_next_det_q  <= 1'b0;
      count_stream_shift_q     <= 1'b0;
      count_stream_shift_det_q <= 1'b0;
      count_stream_end_q       <= 1'b0;
    end else begin
      count_stream_next_det_q <= count_next_det;
      count_stream_shift_q <= count_shift_pulse_q;
      count_stream_shift_det_q <= count_checking & count_bist_q & count_shift_pulse_q
                                & count_slot_det;
      count_stream_end_q       <= count_checking & count_bist_q & count_shift_pulse_q
                                & count_slot_det & (count_shifts_q == count_shift_last_q)
                                & (count_captures_q == count_det_last);
    end
  end

  uvl_guard_stream u_stream (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .decomp_prpg_inject       (decomp_prpg_inject),
      .decomp_guard_stream      (decomp_guard_stream),
      .count_bist_q             (count_bist_q),
      .count_checking           (count_checking),
      .count_load_commit_q      (count_load_commit_q),
      .count_retry_start_q      (count_retry_start_q),
      .count_channels_q         (count_channels_q),
      .count_stream_len_q       (count_stream_len_q),
      .count_stream_next_det_q  (count_stream_next_det_q),
      .count_stream_shift_q     (count_stream_shift_q),
      .count_stream_shift_det_q (count_stream_shift_det_q),
      .count_stream_end_q       (count_stream_end_q),
      .log_run_start            (log_run_start),
      .log_in_run               (log_in_run),
      .log_exit_run_q           (log_exit_run_q),
      .stream_parity_error_q    (count_stream_parity_error_q),
      .stream_parity_error_inv_q(count_stream_parity_error_inv_q),
      .stream_length_error_q    (count_stream_length_error_q),
      .stream_length_error_inv_q(count_stream_length_error_inv_q)
  );

  // Low-toggle selection and capture trains
  uvl_guard_stimulus u_stimulus (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .access_unit_cfg            (access_unit_cfg),
      .seq_guard_events           (seq_guard_events),
      .seq_prpg_ctrl              (seq_prpg_ctrl),
      .store_guard_record         (store_guard_record),
      .occ_guard_events           (occ_guard_events),
      .count_bist_q               (count_bist_q),
      .count_shift_len_q          (count_shift_len_q),
      .count_patterns_q           (count_patterns_q),
      .count_interval             (count_commits_q[INTERVAL_W-1:0]),
      .log_run_start              (log_run_start),
      .log_in_run                 (log_in_run),
      .log_exit_run_q             (log_exit_run_q),
      .log_stop_q                 (log_stop_q),
      .stimulus_toggle_error_q    (count_toggle_error_q),
      .stimulus_toggle_error_inv_q(count_toggle_error_inv_q),
      .stimulus_train_error_q     (count_train_error_q),
      .stimulus_train_error_inv_q (count_train_error_inv_q)
  );

endmodule
