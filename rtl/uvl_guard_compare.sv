// Expected signature and the two compare trees
//
// We keep the expected signature twice, true and complemented, each with a
// pending copy loaded from the staged record and an active copy switched by
// the unload tag. The flag for a record without a diagnostic table travels
// the same way. Tree A tests the MISR signature for equality with the true
// copy and tree B tests the complemented signature against the complemented
// copy for a mismatch. Each tree ends in its own rail flop, so one stuck node
// cannot make both rails read pass.
module uvl_guard_compare
  import uvl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Shared bundles, only some fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_guard_t   seq_guard_events,
    input seq_unload_t  seq_unload_tag,
    input record_head_t store_guard_record,
    input misr_guard_t  misr_guard_sig,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                  compare_valid_q1,
    output logic [INTERVAL_W-1:0] compare_interval_q1,
    output logic [    MISR_W-1:0] compare_signature_q1,
    output logic                  compare_valid_q2,
    output logic [INTERVAL_W-1:0] compare_interval_q2,
    output logic                  compare_rail_a_pass_q2,
    output logic                  compare_rail_b_fail_q2,
    output logic                  compare_diag_q2,
    output logic                  compare_no_table_q2
);

  localparam int unsigned CHUNK_W = 8;
  localparam int unsigned NUM_CHUNKS = MISR_W / CHUNK_W;

  // Expected values
  logic [    MISR_W-1:0] expected_pending_q;
  logic [    MISR_W-1:0] expected_pending_inv_q;
  logic [    MISR_W-1:0] expected_active_q;
  logic [    MISR_W-1:0] expected_active_inv_q;
  logic                  expected_switch;
  logic                  no_table_pending_q;
  logic                  no_table_active_q;
  logic                  compare_diag_q1;
  logic                  compare_no_table_q1;

  // Tree A, equality on true values
  logic [NUM_CHUNKS-1:0] tree_a_chunk_equal_q1;
  logic                  tree_a_equal;

  // Tree B, mismatch on complemented values
  logic [    MISR_W-1:0] tree_b_signature_inv;
  logic [NUM_CHUNKS-1:0] tree_b_chunk_mismatch_q1;
  logic                  tree_b_mismatch;

  logic                  compare_strobe;

  // Pending and active expected signature
  assign expected_switch = seq_unload_tag.sample
                         & seq_unload_tag.tag.unload_valid
                         & seq_unload_tag.tag.pattern_first
                         & seq_unload_tag.tag.slot_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_pending_q     <= '0;
      expected_pending_inv_q <= '1;
    end else if (seq_guard_events.pending_load) begin
      expected_pending_q     <= store_guard_record.signature;
      expected_pending_inv_q <= ~store_guard_record.signature;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_active_q     <= '0;
      expected_active_inv_q <= '1;
    end else if (expected_switch) begin
      expected_active_q     <= expected_pending_q;
      expected_active_inv_q <= expected_pending_inv_q;
    end
  end

  // Diagnostic table present
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      no_table_pending_q <= 1'b1;
    end else if (seq_guard_events.pending_load) begin
      no_table_pending_q <= store_guard_record.diag_addr == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      no_table_active_q <= 1'b1;
    end else if (expected_switch) begin
      no_table_active_q <= no_table_pending_q;
    end
  end

  // Stage 1, chunk compares
  // The chunks read the MISR output flops directly. The slot schedule puts
  // the next active switch at least two edges after this stage loads.
  assign compare_strobe       = misr_guard_sig.sig_valid & misr_guard_sig.tag.pattern_last;
  assign tree_b_signature_inv = ~misr_guard_sig.signature;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid_q1 <= 1'b0;
    end else begin
      compare_valid_q1 <= compare_strobe;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_interval_q1   <= '0;
      compare_diag_q1       <= 1'b0;
      compare_no_table_q1   <= 1'b1;
      compare_signature_q1  <= '0;
      tree_a_chunk_equal_q1 <= '0;
    end else if (compare_strobe) begin
      compare_interval_q1  <= misr_guard_sig.tag.interval;
      compare_diag_q1      <= misr_guard_sig.tag.diag;
      compare_no_table_q1  <= no_table_active_q;
      compare_signature_q1 <= misr_guard_sig.signature;
      for (int unsigned chunk = 0; chunk < NUM_CHUNKS; chunk++) begin
        tree_a_chunk_equal_q1[chunk] <=
            misr_guard_sig.signature[chunk*CHUNK_W+:CHUNK_W]
            == expected_active_q[chunk*CHUNK_W+:CHUNK_W];
      end
    end
  end

  // Tree B loads in every cycle, so that its result does not depend on the
  // compare valid of tree A. Both valid copies mark the cycle that holds a
  // compare.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_b_chunk_mismatch_q1 <= '1;
    end else begin
      for (int unsigned chunk = 0; chunk < NUM_CHUNKS; chunk++) begin
        tree_b_chunk_mismatch_q1[chunk] <=
            |(tree_b_signature_inv[chunk*CHUNK_W+:CHUNK_W]
            ^ expected_active_inv_q[chunk*CHUNK_W+:CHUNK_W]);
      end
    end
  end

  // Stage 2, tree roots into the rail flops
  assign tree_a_equal    = &tree_a_chunk_equal_q1;
  assign tree_b_mismatch = |tree_b_chunk_mismatch_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid_q2 <= 1'b0;
    end else begin
      compare_valid_q2 <= compare_valid_q1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_interval_q2    <= '0;
      compare_diag_q2        <= 1'b0;
      compare_no_table_q2    <= 1'b1;
      compare_rail_a_pass_q2 <= 1'b0;
    end else if (compare_valid_q1) begin
      compare_interval_q2    <= compare_interval_q1;
      compare_diag_q2        <= compare_diag_q1;
      compare_no_table_q2    <= compare_no_table_q1;
      compare_rail_a_pass_q2 <= tree_a_equal;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_rail_b_fail_q2 <= 1'b1;
    end else begin
      compare_rail_b_fail_q2 <= tree_b_mismatch;
    end
  end

endmodule
