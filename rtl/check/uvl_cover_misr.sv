// MISR parity cover points
module uvl_cover_misr
  import uvl_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input mode_e         access_misr_mode,
    // Only the check error is read
    /* verilator lint_off UNUSEDSIGNAL */
    input compact_misr_t compact_misr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          misr_snapshot_tag_error
);

  // Compactor check error taken into the parity error in each mode
  c_check_error_bist :
  cover property (@(posedge clk) disable iff (!rst_n)
      compact_misr_data.check_error && (access_misr_mode == MODE_BIST));
  c_check_error_mfg :
  cover property (@(posedge clk) disable iff (!rst_n)
      compact_misr_data.check_error && (access_misr_mode == MODE_MFG));

  c_snapshot_tag_error :
  cover property (@(posedge clk) disable iff (!rst_n) misr_snapshot_tag_error);

endmodule
