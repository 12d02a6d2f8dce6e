// Sequencer cover points
module uvl_cover_seq
  import uvl_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    // Only a few fields of each bundle are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cmd_t                        access_unit_cmd,
    input store_seq_t                  store_seq_record,
    input isol_seq_t                   isol_seq_status,
    input occ_seq_t                    occ_seq_status,
    input seq_decomp_t                 seq_decomp_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input decomp_seq_t                 decomp_seq_ready,
    input seq_state_e                  state_q,
    input logic                        mode_mfg,
    input logic                        slot_prelude,
    input logic                        slot_sync,
    input logic                        window_load,
    input logic                        slot_first,
    input logic                        decide_go,
    input logic                        decide_wait_stream,
    input logic                        stream_wait_q,
    input logic                        stream_first,
    input logic                        stream_first_last,
    input logic                        decide_hold,
    input logic                        decide_wait_record,
    input logic                        decide_reseed,
    input logic                        decide_capture,
    input logic                        record_missing,
    input logic                        unload_missing,
    input cap_cfg_t                    capture_cfg,
    input logic                        exit_now,
    input logic                        decide_retry,
    input logic                        retry_diag_q,
    input logic                        tp_commit_q,
    input logic        [TP_GROUPS-1:0] tp_en_q
);

  logic abort;
  logic pause;
  logic droop_abort;
  logic mfg_shift;
  logic mfg_warmup;

  assign abort       = access_unit_cmd.abort;
  assign pause       = isol_seq_status.pause;
  assign droop_abort = isol_seq_status.droop_abort;
  assign mfg_shift   = mode_mfg && !slot_prelude && (state_q == SEQ_SHIFT);
  assign mfg_warmup  = slot_prelude && !slot_sync;

  // Abort in every phase
  c_abort_entry :
  cover property (@(posedge clk) disable iff (!rst_n) abort && (state_q == SEQ_ENTRY));
  c_abort_settle :
  cover property (@(posedge clk) disable iff (!rst_n) abort && (state_q == SEQ_SETTLE));
  c_abort_record :
  cover property (@(posedge clk) disable iff (!rst_n) abort && (state_q == SEQ_RECORD));
  c_abort_shift :
  cover property (@(posedge clk) disable iff (!rst_n) abort && (state_q == SEQ_SHIFT));
  c_abort_capture :
  cover property (@(posedge clk) disable iff (!rst_n) abort && (state_q == SEQ_CAPTURE));
  c_abort_drain :
  cover property (@(posedge clk) disable iff (!rst_n) abort && (state_q == SEQ_DRAIN));
  c_abort_halt :
  cover property (@(posedge clk) disable iff (!rst_n) abort && (state_q == SEQ_HALT));
  c_abort_exit :
  cover property (@(posedge clk) disable iff (!rst_n) abort && (state_q == SEQ_EXIT));
  c_abort_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) abort && (state_q == SEQ_CANCEL));
  c_abort_mfg_sync :
  cover property (@(posedge clk) disable iff (!rst_n) abort && slot_sync);
  c_abort_mfg_warmup :
  cover property (@(posedge clk) disable iff (!rst_n) abort && mfg_warmup);
  c_abort_mfg_shift :
  cover property (@(posedge clk) disable iff (!rst_n) abort && mfg_shift);

  // Droop pause in every window phase
  c_droop_settle :
  cover property (@(posedge clk) disable iff (!rst_n) pause && (state_q == SEQ_SETTLE));
  c_droop_record :
  cover property (@(posedge clk) disable iff (!rst_n) pause && (state_q == SEQ_RECORD));
  c_droop_shift :
  cover property (@(posedge clk) disable iff (!rst_n) pause && (state_q == SEQ_SHIFT));
  c_droop_capture :
  cover property (@(posedge clk) disable iff (!rst_n) pause && (state_q == SEQ_CAPTURE));
  c_droop_drain :
  cover property (@(posedge clk) disable iff (!rst_n) pause && (state_q == SEQ_DRAIN));
  c_droop_reseed :
  cover property (@(posedge clk) disable iff (!rst_n) decide_hold && window_load && !mode_mfg);

  // A droop warning in manufacturing mode aborts the run
  c_droop_mfg_sync :
  cover property (@(posedge clk) disable iff (!rst_n) droop_abort && slot_sync);
  c_droop_mfg_warmup :
  cover property (@(posedge clk) disable iff (!rst_n) droop_abort && mfg_warmup);
  c_droop_mfg_shift :
  cover property (@(posedge clk) disable iff (!rst_n) droop_abort && mfg_shift);

  // Waits for OTP
  c_wait_record :
  cover property (@(posedge clk) disable iff (!rst_n) decide_wait_record && record_missing);
  c_wait_override :
  cover property (@(posedge clk) disable iff (!rst_n) decide_wait_record && unload_missing);

  // Low-toggle share of each interval
  logic [2:0] share;
  assign share = store_seq_record.head.low_toggle;

  c_toggle_share_0 :
  cover property (@(posedge clk) disable iff (!rst_n) decide_reseed && share == 0);
  c_toggle_share_1 :
  cover property (@(posedge clk) disable iff (!rst_n) decide_reseed && share == 1);
  c_toggle_share_2 :
  cover property (@(posedge clk) disable iff (!rst_n) decide_reseed && share == 2);
  c_toggle_share_3 :
  cover property (@(posedge clk) disable iff (!rst_n) decide_reseed && share == 3);
  c_toggle_share_4 :
  cover property (@(posedge clk) disable iff (!rst_n) decide_reseed && share == 4);
  c_toggle_share_5 :
  cover property (@(posedge clk) disable iff (!rst_n) decide_reseed && share == 5);
  c_toggle_share_6 :
  cover property (@(posedge clk) disable iff (!rst_n) decide_reseed && share == 6);
  c_toggle_share_7 :
  cover property (@(posedge clk) disable iff (!rst_n) decide_reseed && share == 7);

  // Shortest and longest capture windows in manufacturing mode
  logic capture_shortest;
  logic capture_longest;
  assign capture_shortest = (capture_cfg.pulses_a_m1 == 2'd0) && (capture_cfg.pulses_b_m1 == 2'd0)
      && (capture_cfg.stagger == 3'd0);
  assign capture_longest = (capture_cfg.pulses_a_m1 == 2'd0) && (capture_cfg.pulses_b_m1 == 2'd3)
      && !capture_cfg.b_first && (capture_cfg.stagger == 3'd6);

  c_mfg_capture_shortest :
  cover property (@(posedge clk) disable iff (!rst_n) decide_capture && mode_mfg && capture_shortest);
  c_mfg_capture_longest :
  cover property (@(posedge clk) disable iff (!rst_n) decide_capture && mode_mfg && capture_longest);

  // Test-point word
  // Each group switched on and off by the words of one run
  logic [TP_GROUPS-1:0] tp_seen_on_q;
  logic [TP_GROUPS-1:0] tp_seen_off_q;
  logic                 tp_retry_q;
  logic                 tp_diag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_seen_on_q  <= '0;
      tp_seen_off_q <= '0;
      tp_retry_q    <= 1'b0;
      tp_diag_q     <= 1'b0;
    end else if (state_q == SEQ_IDLE) begin
      tp_seen_on_q  <= '0;
      tp_seen_off_q <= '0;
      tp_retry_q    <= 1'b0;
      tp_diag_q     <= 1'b0;
    end else begin
      if (tp_commit_q) begin
        tp_seen_on_q  <= tp_seen_on_q | tp_en_q;
        tp_seen_off_q <= tp_seen_off_q | ~tp_en_q;
      end
      if (decide_retry) begin
        tp_retry_q <= !retry_diag_q;
        tp_diag_q  <= retry_diag_q;
      end else if (tp_commit_q) begin
        tp_retry_q <= 1'b0;
        tp_diag_q  <= 1'b0;
      end
    end
  end

  // One point per group, so that the coverage report names a missing one
  if (TP_GROUPS != 16) begin : g_tp_groups_check
    $error("uvl_cover_seq names 16 test-point groups");
  end

  c_tp_group_0_on_off :
  cover property (@(posedge clk) disable iff (!rst_n) tp_seen_on_q[0] && tp_seen_off_q[0]);
  c_tp_group_1_on_off :
  cover property (@(posedge clk) disable iff (!rst_n) tp_seen_on_q[1] && tp_seen_off_q[1]);
  c_tp_group_2_on_off :
  cover property (@(posedge clk) disable iff (!rst_n) tp_seen_on_q[2] && tp_seen_off_q[2]);
  c_tp_group_3_on_off :
  cover property (@(posedge clk) disable iff (!rst_n) tp_seen_on_q[3] && tp_seen_off_q[3]);
  c_tp_group_4_on_off :
  cover property (@(posedge clk) disable iff (!rst_n) tp_seen_on_q[4] && tp_seen_off_q[4]);
  c_tp_group_5_on_off :
  cover property (@(posedge clk) disable iff (!rst_n) tp_seen_on_q[5] && tp_seen_off_q[5]);
  c_tp_group_6_on_off :
  cover property (@(posedge clk) disable iff (!rst_n) tp_seen_on_q[6] && tp_seen_off_q[6]);
  c_tp_group_7_on_off :
  cover property (@(posedge clk) disable iff (!rst_n) tp_seen_on_q[7] && tp_seen_off_q[7]);
  c_tp_group_8_on_off :
  cover property (@(posedge clk) disable iff (!rst_n) tp_seen_on_q[8] && tp_seen_off_q[8]);
  c_tp_group_9_on_off :
  cover property (@(posedge clk) disable iff (!rst_n) tp_seen_on_q[9] && tp_seen_off_q[9]);
  c_tp_group_10_on_off :
  cover property (@(posedge clk) disable iff (!rst_n) tp_seen_on_q[10] && tp_seen_off_q[10]);
  c_tp_group_11_on_off :
  cover property (@(posedge clk) disable iff (!rst_n) tp_seen_on_q[11] && tp_seen_off_q[11]);
  c_tp_group_12_on_off :
  cover property (@(posedge clk) disable iff (!rst_n) tp_seen_on_q[12] && tp_seen_off_q[12]);
  c_tp_group_13_on_off :
  cover property (@(posedge clk) disable iff (!rst_n) tp_seen_on_q[13] && tp_seen_off_q[13]);
  c_tp_group_14_on_off :
  cover property (@(posedge clk) disable iff (!rst_n) tp_seen_on_q[14] && tp_seen_off_q[14]);
  c_tp_group_15_on_off :
  cover property (@(posedge clk) disable iff (!rst_n) tp_seen_on_q[15] && tp_seen_off_q[15]);

  c_tp_retry_word :
  cover property (@(posedge clk) disable iff (!rst_n) tp_commit_q && tp_retry_q && tp_en_q != '0);
  c_tp_diag_word :
  cover property (@(posedge clk) disable iff (!rst_n) tp_commit_q && tp_diag_q && tp_en_q != '0);
  c_tp_abort_in_train :
  cover property (@(posedge clk) disable iff (!rst_n)
      exit_now && occ_seq_status.capture_busy && tp_en_q != '0);
  c_tp_droop_reseed_change :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide_hold && window_load && !mode_mfg && store_seq_record.head_valid
      && store_seq_record.head.tp_word != tp_en_q);
  c_tp_mfg_word :
  cover property (@(posedge clk) disable iff (!rst_n) tp_commit_q && mode_mfg && tp_en_q != '0);

  // Deterministic top-up slots
  c_stream_wait :
  cover property (@(posedge clk) disable iff (!rst_n) decide_wait_stream);
  c_stream_wait_window_first :
  cover property (@(posedge clk) disable iff (!rst_n) decide_wait_stream && slot_first);
  c_stream_wait_interval_first :
  cover property (@(posedge clk) disable iff (!rst_n) decide_wait_stream && window_load);
  c_stream_wait_droop :
  cover property (@(posedge clk) disable iff (!rst_n) decide_hold && stream_wait_q);
  c_stream_droop_reseed :
  cover property (@(posedge clk) disable iff (!rst_n) decide_hold && window_load && stream_first);
  c_stream_single_slot :
  cover property (@(posedge clk) disable iff (!rst_n) decide_go && stream_first_last);
  c_stream_retry :
  cover property (@(posedge clk) disable iff (!rst_n) decide_retry && seq_decomp_ctrl.channels != '0);

  // Ready implies a word held with bits left
  c_stream_flush_word :
  cover property (@(posedge clk) disable iff (!rst_n) seq_decomp_ctrl.flush && decomp_seq_ready.ready);

endmodule
