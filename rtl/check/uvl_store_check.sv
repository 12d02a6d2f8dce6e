// OTP reader checks
module uvl_store_check
  import uvl_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    // Shared bundles, only some fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_store_t         seq_store_ctrl,
    input logic               otp_req,
    input logic               otp_rvalid,
    input store_seq_t         store_seq_record,
    input store_guard_t       store_guard_status,
    input store_state_e       store_guard_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [1:0] stage_busy_q,
    input logic         [1:0] stage_valid_q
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
  ));

  a_release_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_store_ctrl.release_stage && !store_cmd |-> store_seq_record.head_valid);

  // Counter
  a_count_never_falls :
  assert property (@(posedge clk) disable iff (!rst_n) store_guard_status.corrected_count >= $past(
      store_guard_status.corrected_count
  ));

endmodule
