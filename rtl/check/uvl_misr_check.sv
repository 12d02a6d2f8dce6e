// MISR checks
module uvl_misr_check
  import uvl_pkg::*;
// Checkers take whole bundles and read only some fields
/* verilator lint_off UNUSEDSIGNAL */
(
    input logic                       clk,
    input logic                       rst_n,
    input mode_e                      access_misr_mode,
    input compact_misr_t              compact_misr_data,
    input misr_guard_t                misr_guard_sig,
    input logic          [MISR_W-1:0] misr_signature_q,
    input logic                       misr_parity_q,
    input logic          [MISR_W-1:0] misr_snapshot_q,
    input logic                       misr_snapshot_parity_q,
    input win_tag_t                   misr_snapshot_tag_q,
    input logic                       misr_snapshot_tag_parity_q
);
  /* verilator lint_on UNUSEDSIGNAL */

  logic misr_check_fold;

  assign misr_check_fold = compact_misr_data.valid && compact_misr_data.tag.unload_valid
                         && access_misr_mode == MODE_BIST;

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(compact_misr_data.valid));

  // Parity duplicate
  a_parity_agrees :
  assert property (@(posedge clk) disable iff (!rst_n) misr_parity_q == ^misr_signature_q);

  a_snapshot_parity_agrees :
  assert property (@(posedge clk) disable iff (!rst_n) misr_snapshot_parity_q == ^misr_snapshot_q);

  a_snapshot_tag_parity_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
      misr_snapshot_tag_parity_q == ^misr_snapshot_tag_q);

  // The compactor's check error reaches the guard in both modes
  a_check_error_latched :
  assert property (@(posedge clk) disable iff (!rst_n)
      compact_misr_data.check_error |=> misr_guard_sig.parity_error);

  a_word_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      misr_check_fold |-> compact_misr_data.parity == ^compact_misr_data.data);

  a_parity_error_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      misr_guard_sig.parity_error |=> misr_guard_sig.parity_error);

  // Folds and snapshots
  a_no_fold_without_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !misr_check_fold |=> $stable(
      misr_signature_q
  ) && $stable(
      misr_parity_q
  ));

  a_snapshot_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) misr_guard_sig.sig_valid |-> $past(
      misr_check_fold && compact_misr_data.tag.slot_last
  ));

  a_last_fold_snapshots :
  assert property (@(posedge clk) disable iff (!rst_n)
      misr_check_fold && compact_misr_data.tag.slot_last |=> misr_guard_sig.sig_valid);

  a_snapshot_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      misr_guard_sig.sig_valid |-> misr_guard_sig.tag == $past(
      compact_misr_data.tag
  ));

  a_snapshot_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      misr_guard_sig.sig_valid |-> misr_guard_sig.signature == misr_signature_q);

endmodule
