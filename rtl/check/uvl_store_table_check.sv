// Override table and diagnostic word reader checks
module uvl_store_table_check
  import uvl_pkg::*;
// Checkers take whole bundles and read only some fields
/* verilator lint_off UNUSEDSIGNAL */
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    table_start,
    input logic                                    table_stop,
    input logic                                    table_enable,
    input logic                                    table_req_valid,
    input logic                                    table_req_issue,
    input logic                                    unload_start,
    input logic         [INTERVAL_W+PATTERN_W-1:0] unload_key,
    input logic                                    tbl_done_q,
    input logic         [          INTERVAL_W-1:0] tbl_interval_q,
    input logic         [           PATTERN_W-1:0] chk_pattern_q,
    input logic                                    hold_push,
    input logic                                    rsp_key,
    input logic         [INTERVAL_W+PATTERN_W-1:0] hold_key,
    input logic                                    mirror_valid_q,
    input logic         [INTERVAL_W+PATTERN_W-1:0] mirror_key_q,
    input logic                                    hold_busy_q,
    input logic                                    hold_full_q,
    input logic                                    diag_run_q,
    input logic                                    diag_full_q,
    input logic                                    diag_deliver,
    input store_xmask_t                            store_xmask_stage,
    input store_diag_t                             store_diag_word
);
  /* verilator lint_on UNUSEDSIGNAL */

  logic table_cmd;

  assign table_cmd = table_start || table_stop;

  // Reads only while the store runs, and only what was asked for
  a_issue_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_req_issue |-> table_req_valid && table_enable);

  // Every entry of a pattern is in the stage when the pattern starts, so no
  // entry is ever applied late
  a_entries_staged_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      unload_start && table_enable && !table_cmd |->
      tbl_done_q || (unload_key < {tbl_interval_q, chk_pattern_q}));

  // The stage only takes entries of the pattern it holds
  a_push_same_pattern :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_push && mirror_valid_q |-> hold_key == mirror_key_q);

  // Entries of a pattern that has started are never pushed
  a_push_not_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      unload_start && !table_cmd |-> !(hold_full_q && hold_key == unload_key));

  a_push_needs_full_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hold_push |-> hold_full_q && hold_busy_q);

  // A key asked for ahead of the push never lands on an entry still held
  a_key_lands_on_free_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_key && !table_cmd |-> !hold_full_q || hold_push);

  // Outputs
  a_push_and_clear_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(store_xmask_stage.push && store_xmask_stage.clear));

  a_diag_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_diag_word.valid |=> !store_diag_word.valid);

  a_diag_only_in_rerun :
  assert property (@(posedge clk) disable iff (!rst_n) diag_deliver |-> diag_run_q && diag_full_q);

endmodule
