// Guard health and count cover points
module uvl_cover_health
  import uvl_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    // Only the mode is read
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t                       access_unit_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [          3:0] health_onehot_ok,
    input seq_state_e                 health_seq_state_q,
    input logic                       health_tp_change_q,
    input logic                       count_tp_commit_edge,
    input logic                       health_tp_exit_edge,
    input logic                       health_tp_safe_edge,
    input logic                       health_tp_change_bad,
    input logic                       health_run_status_bad,
    input logic                       health_prpg_parity_diff_q,
    input logic                       health_misr_parity_q,
    input logic                       health_tp_commit,
    input logic       [TP_GROUPS-1:0] health_tp_en_q,
    input logic                       health_tp_window_q,
    input logic                       health_tp_safe_q,
    input logic       [TP_GROUPS-1:0] health_tp_source_q,
    input logic       [TP_GROUPS-1:0] health_tp_word_inv_q,
    input logic                       health_tp_mismatch,
    input logic                       health_tp_outside,
    input logic                       health_tp_mode_q,
    input logic                       health_tp_mode_error,
    input logic                       health_tp_change_held_q,
    input logic                       health_idle_running,
    input logic                       health_idle_bad
);

  // Upsets seen by the health checks, one per checked unit
  c_upset_seq :
  cover property (@(posedge clk) disable iff (!rst_n) !health_onehot_ok[0]);
  c_upset_occ :
  cover property (@(posedge clk) disable iff (!rst_n) !health_onehot_ok[1]);
  c_upset_isol :
  cover property (@(posedge clk) disable iff (!rst_n) !health_onehot_ok[2]);
  c_upset_store :
  cover property (@(posedge clk) disable iff (!rst_n) !health_onehot_ok[3]);
  c_upset_prpg :
  cover property (@(posedge clk) disable iff (!rst_n) health_prpg_parity_diff_q);
  c_upset_misr :
  cover property (@(posedge clk) disable iff (!rst_n) health_misr_parity_q);

  // Test-point word: nonzero commits in each mode, both faults, and the
  // copy cleared with a word in it at the exit and in the safe state
  logic tp_commit_word;
  logic tp_copy_held;

  assign tp_commit_word = health_tp_commit && health_tp_window_q && (health_tp_source_q != '0);
  assign tp_copy_held   = health_tp_word_inv_q != '1;

  c_tp_commit_bist :
  cover property (@(posedge clk) disable iff (!rst_n)
      tp_commit_word && (access_unit_cfg.len.mode == MODE_BIST));
  c_tp_commit_mfg :
  cover property (@(posedge clk) disable iff (!rst_n)
      tp_commit_word && (access_unit_cfg.len.mode == MODE_MFG));
  c_tp_port_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) health_tp_mismatch);
  c_tp_outside_windows :
  cover property (@(posedge clk) disable iff (!rst_n) health_tp_outside);
  c_tp_clear_exit :
  cover property (@(posedge clk) disable iff (!rst_n)
      tp_copy_held && !health_tp_window_q && !health_tp_safe_q);
  c_tp_clear_safe :
  cover property (@(posedge clk) disable iff (!rst_n)
      tp_copy_held && health_tp_window_q && health_tp_safe_q);

  // Test-point word changes at each of the three edges, and at another edge
  c_tp_change_commit :
  cover property (@(posedge clk) disable iff (!rst_n) health_tp_change_q && count_tp_commit_edge);
  c_tp_change_exit :
  cover property (@(posedge clk) disable iff (!rst_n) health_tp_change_q && health_tp_exit_edge);
  c_tp_change_safe :
  cover property (@(posedge clk) disable iff (!rst_n) health_tp_change_q && health_tp_safe_edge);
  c_tp_change_bad :
  cover property (@(posedge clk) disable iff (!rst_n) health_tp_change_bad);

  // A change at a wrong edge still held after the port has settled
  c_tp_change_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      health_tp_change_held_q && !health_tp_change_bad && !health_tp_change_q);

  // Commit edge with no change of the port, against a different word
  c_tp_commit_missed :
  cover property (@(posedge clk) disable iff (!rst_n)
      health_tp_commit && health_tp_window_q && !health_tp_change_q
      && (health_tp_en_q != health_tp_source_q));

  // Run status that differs from the sequencer's state, with no run and in one
  c_run_status_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      health_run_status_bad && (health_seq_state_q == SEQ_IDLE));
  c_run_status_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      health_run_status_bad && (health_seq_state_q != SEQ_IDLE));

  // Test-point mode low in TEST or CAPTURE, and high in any other state
  c_tp_mode_low_in_test :
  cover property (@(posedge clk) disable iff (!rst_n) health_tp_mode_error && !health_tp_mode_q);
  c_tp_mode_high_outside_test :
  cover property (@(posedge clk) disable iff (!rst_n) health_tp_mode_error && health_tp_mode_q);

  // Running while both units are idle: a fault-free cycle of it, and the check
  // firing
  c_idle_running :
  cover property (@(posedge clk) disable iff (!rst_n) health_idle_running);
  c_idle_running_error :
  cover property (@(posedge clk) disable iff (!rst_n) health_idle_bad);

endmodule
