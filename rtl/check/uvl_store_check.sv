// OTP reader checks
module uvl_store_check
  import uvl_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    // Shared bundles, only some fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_store_t                    seq_store_ctrl,
    input logic                          otp_req,
    input logic                          otp_rvalid,
    input store_seq_t                    store_seq_record,
    input store_guard_t                  store_guard_status,
    input store_state_e                  store_guard_state,
    input cfg_len_t                      access_store_len,
    /* verilator lint_on UNUSEDSIGNAL */
    input record_head_t                  store_guard_record,
    input logic         [    RING_W-1:0] store_prpg_seed,
    input logic         [NUM_CHAINS-1:0] store_xmask_base,
    input logic         [           1:0] stage_busy_q,
    input logic         [           1:0] stage_valid_q,
    input logic                          state_idle,
    input logic                          state_error,
    input logic                          table_unload_staged,
    input logic                          topup_image_q,
    input logic                          cmd_start
);

  logic store_cmd;

  assign store_cmd = seq_store_ctrl.start || seq_store_ctrl.stop || seq_store_ctrl.restart;

  // State encoding
  a_state_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(store_guard_state));

  // OTP port
  a_req_single_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) otp_req |=> !otp_req);

  a_req_counted_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) otp_req |-> store_guard_status.otp_wait);

  a_one_read_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) otp_req |-> $past(
      !store_guard_status.otp_wait || (otp_rvalid && !otp_req)
  ));

  a_no_read_after_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      (store_guard_state == STORE_ERROR || store_guard_state == STORE_IDLE) |-> !otp_req);

  // Staging buffer
  a_valid_stage_is_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (stage_valid_q & ~stage_busy_q) == '0);

  a_head_needs_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_seq_record.head_valid |-> store_guard_status.header_ok);

  a_head_held_until_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_seq_record.head_valid && !seq_store_ctrl.release_stage && !store_cmd |=>
      store_seq_record.head_valid && $stable(
      store_seq_record.head
  ) && $stable(
      store_prpg_seed
  ) && $stable(
      store_xmask_base
  ) && $stable(
      store_guard_record
  ));

  a_release_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_store_ctrl.release_stage && !store_cmd |-> store_seq_record.head_valid);

  // A record that failed a check never becomes valid, and no stage does
  // once an error has stopped the reads
  a_no_valid_after_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_error && !store_cmd |=> (stage_valid_q & ~$past(
      stage_valid_q
  )) == '0);

  // Top-up word of the head record, as the record check lets it through
  a_topup_only_version_2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_seq_record.head_valid && !topup_image_q |-> store_guard_record.topup == '0);

  a_topup_zero_when_random :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_seq_record.head_valid && (store_guard_record.topup.det_patterns == '0) |->
      store_guard_record.topup == '0);

  a_topup_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_seq_record.head_valid && (store_guard_record.topup.det_patterns != '0) |->
      (store_guard_record.topup.channels inside {4'd1, 4'd2, 4'd4, 4'd8}) &&
      (store_guard_record.low_toggle == '0) && (store_guard_record.topup.stream_len != '0) &&
      (store_guard_record.topup.det_patterns <= {1'b0, access_store_len.pattern_last} + 1'b1));

  a_topup_to_sequencer :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_seq_record.head_valid |->
      (store_seq_record.head.det_patterns == store_guard_record.topup.det_patterns) &&
      (store_seq_record.head.channels == store_guard_record.topup.channels));

  // Unload ready
  // The ready flop lags the staged test by one cycle, and the staged test
  // only rises between commands while the named pattern holds.
  a_ready_only_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_seq_record.unload_ready && seq_store_ctrl.unload_next.valid &&
      $stable(
      seq_store_ctrl.unload_next
  ) && !store_cmd && !$past(
      store_cmd
  ) |-> state_idle || state_error || table_unload_staged);

  a_no_ready_in_error :
  assert property (@(posedge clk) disable iff (!rst_n) state_error && $past(
      state_error
  ) && seq_store_ctrl.unload_next.valid |-> !store_seq_record.unload_ready);

  // Nothing is read without a start
  logic otp_req_seen_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      otp_req_seen_start <= 1'b0;
    end else if (cmd_start) begin
      otp_req_seen_start <= 1'b1;
    end
  end

  a_no_read_unstarted :
  assert property (@(posedge clk) disable iff (!rst_n) otp_req |-> otp_req_seen_start);

  // Counter
  a_count_never_falls :
  assert property (@(posedge clk) disable iff (!rst_n) store_guard_status.corrected_count >= $past(
      store_guard_status.corrected_count
  ));

endmodule
