// Override table and diagnostic word reader of uvl_store
//
// We walk the override tables of the run's intervals in order, one entry of
// two words at a time, into a hold register, and push each checked entry into
// the X-mask stage once the stage is free or already holds its pattern. The
// entry in the hold is the look-ahead that tells us the pattern before it is
// complete. In a diagnostic re-run we also read one table word per pattern
// into a second hold and hand it to uvl_diag when that pattern starts to unload.
module uvl_store_table
  import uvl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Run control from uvl_store
    input logic                  table_start,
    input logic                  table_stop,
    input logic                  table_enable,
    input logic                  table_diag,
    input logic [INTERVAL_W-1:0] table_first_index,
    input logic [INTERVAL_W-1:0] table_last_index,
    input logic [ PATTERN_W-1:0] table_pattern_last,

    // Record of table_interval from the staging buffer
    output logic [INTERVAL_W-1:0] table_interval,
    input  logic                  desc_valid,
    input  logic [           7:0] desc_count,
    input  logic [OTP_ADDR_W-1:0] desc_addr,
    input  logic [OTP_ADDR_W-1:0] desc_diag_addr,

    // Reads
    output logic                         table_req_valid,
    output logic        [OTP_ADDR_W-1:0] table_req_addr,
    output store_read_e                  table_req_kind,
    input  logic                         table_req_issue,
    input  logic                         table_rsp_valid,
    input  store_read_e                  table_rsp_kind,
    input  logic        [OTP_DATA_W-1:0] table_rsp_data,
    output logic                         table_rsp_bad,

    // Unload side
    input  seq_unload_t  seq_unload_tag,
    input  unload_next_t table_unload_next,
    output logic         table_unload_staged,
    output store_xmask_t store_xmask_stage,
    output store_diag_t  store_diag_word
);

  localparam int unsigned KeyW = INTERVAL_W + PATTERN_W;
  localparam int unsigned EntryCountW = 8;
  localparam int unsigned EntryKeyUsedW = PATTERN_W + GROUP_W;

  // Pattern start of the unload side
  logic            unload_start;
  logic [KeyW-1:0] unload_key;

  assign unload_start = seq_unload_tag.sample && seq_unload_tag.tag.unload_valid &&
      seq_unload_tag.tag.slot_first;
  assign unload_key = {seq_unload_tag.tag.interval, seq_unload_tag.tag.pattern};

  // Table position
  logic                                   tbl_active_q;
  logic                                   tbl_done_q;
  logic            [      INTERVAL_W-1:0] tbl_interval_q;
  logic            [     EntryCountW-1:0] tbl_left_q;
  logic            [      OTP_ADDR_W-1:0] tbl_addr_q;
  logic            [       PATTERN_W-1:0] chk_pattern_q;
  logic            [NUM_CHAIN_GROUPS-1:0] chk_groups_q;

  // Entry hold
  logic                                   hold_busy_q;
  logic                                   hold_word_due_q;
  logic                                   hold_full_q;
  logic                                   hold_next_q;
  override_entry_t                        hold_entry_q;

  // Stage as uvl_xmask holds it
  logic                                   mirror_valid_q;
  logic            [            KeyW-1:0] mirror_key_q;

  // Diagnostic words
  logic                                   diag_run_q;
  logic            [      INTERVAL_W-1:0] diag_interval_q;
  logic                                   diag_base_valid_q;
  logic                                   diag_off_q;
  logic            [      OTP_ADDR_W-1:0] diag_base_q;
  logic            [       PATTERN_W-1:0] diag_next_q;
  logic                                   diag_requested_all_q;
  logic                                   diag_busy_q;
  logic                                   diag_full_q;
  logic            [       PATTERN_W-1:0] diag_pattern_q;
  logic            [      OTP_DATA_W-1:0] diag_word_q;

  assign table_interval = tbl_interval_q;

  // Descriptor latch
  logic tbl_latch;
  logic tbl_exhausted;
  logic tbl_advance;

  assign tbl_latch     = table_enable && !tbl_active_q && !tbl_done_q && desc_valid;
  assign tbl_exhausted = tbl_active_q && (tbl_left_q == '0) && !hold_busy_q;
  assign tbl_advance   = tbl_exhausted && !table_start && !table_stop;

  // Requests, diagnostic words first, then the second word of an entry, then
  // the first word of the next entry
  logic diag_req;
  logic word_req;
  logic key_req;
  logic hold_free_next;

  assign diag_req = diag_run_q && diag_base_valid_q && !diag_off_q && !diag_busy_q &&
      !diag_requested_all_q;
  assign word_req = hold_word_due_q;
  assign key_req = tbl_active_q && (tbl_left_q != '0) && (!hold_busy_q || hold_free_next);

  always_comb begin
    table_req_valid = table_enable && (diag_req || word_req || key_req);
    table_req_addr  = tbl_addr_q;
    table_req_kind  = STORE_READ_KEY;
    if (diag_req) begin
      table_req_addr = diag_base_q + OTP_ADDR_W'(diag_next_q);
      table_req_kind = STORE_READ_DIAG;
    end else if (word_req) begin
      table_req_kind = STORE_READ_WORD;
    end
  end

  logic issue_diag;
  logic issue_word;
  logic issue_key;

  assign issue_diag = table_req_issue && (table_req_kind == STORE_READ_DIAG);
  assign issue_word = table_req_issue && (table_req_kind == STORE_READ_WORD);
  assign issue_key  = table_req_issue && (table_req_kind == STORE_READ_KEY);

  // Entry checks on word 0
  logic                        rsp_key;
  logic                        rsp_word;
  logic                        rsp_diag;
  logic [       PATTERN_W-1:0] rsp_pattern;
  logic [         GROUP_W-1:0] rsp_group;
  logic [NUM_CHAIN_GROUPS-1:0] rsp_group_bit;
  logic                        rsp_same_pattern;
  logic                        rsp_bad;

  assign rsp_key = table_rsp_valid && (table_rsp_kind == STORE_READ_KEY);
  assign rsp_word = table_rsp_valid && (table_rsp_kind == STORE_READ_WORD);
  assign rsp_diag = table_rsp_valid && (table_rsp_kind == STORE_READ_DIAG);
  assign rsp_pattern = table_rsp_data[0+:PATTERN_W];
  assign rsp_group = table_rsp_data[PATTERN_W+:GROUP_W];
  assign rsp_group_bit = NUM_CHAIN_GROUPS'(1) << rsp_group;
  assign rsp_same_pattern = rsp_pattern == chk_pattern_q;

  assign rsp_bad = rsp_key && ((table_rsp_data[OTP_DATA_W-1:EntryKeyUsedW] != '0) ||
      (rsp_pattern > table_pattern_last) || (rsp_pattern < chk_pattern_q) ||
      (rsp_same_pattern && ((chk_groups_q & rsp_group_bit) != '0)));

  assign table_rsp_bad = rsp_bad;

  // Push into the stage and its pattern start
  logic [KeyW-1:0] hold_key;
  logic            mirror_consume;
  logic            hold_push;

  assign hold_key = {hold_entry_q.interval, hold_entry_q.pattern};
  assign mirror_consume = unload_start && mirror_valid_q && (mirror_key_q == unload_key);
  assign hold_push = hold_full_q && !mirror_consume &&
      (!mirror_valid_q || (mirror_key_q == hold_key));

  // Next key ahead of the push
  // We ask for the next entry's first word as soon as the held entry's second
  // word has been asked for and nothing can stop its push, so that the read
  // engine has our request in the cycle that word is answered. The answer to
  // the new key lands at least one cycle after the held entry's push, also
  // when a pattern start delays that push. The key of the held entry may land
  // in this very cycle, so we compare the one coming in.
  logic [KeyW-1:0] hold_key_now;

  assign hold_key_now = rsp_key ? {tbl_interval_q, rsp_pattern} : hold_key;
  assign hold_free_next = hold_busy_q && !hold_word_due_q && !hold_next_q &&
      (!mirror_valid_q || (mirror_key_q == hold_key_now) || mirror_consume);

  // Table walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_active_q   <= 1'b0;
      tbl_done_q     <= 1'b0;
      tbl_interval_q <= '0;
      tbl_left_q     <= '0;
      tbl_addr_q     <= '0;
      chk_pattern_q  <= '0;
      chk_groups_q   <= '0;
    end else if (table_start || table_stop) begin
      tbl_active_q   <= 1'b0;
      tbl_done_q     <= table_stop;
      tbl_interval_q <= table_first_index;
      tbl_left_q     <= '0;
      chk_pattern_q  <= '0;
      chk_groups_q   <= '0;
    end else begin
      if (tbl_latch) begin
        tbl_active_q <= 1'b1;
        tbl_left_q   <= desc_count;
        tbl_addr_q   <= desc_addr;
      end else if (tbl_advance) begin
        tbl_active_q  <= 1'b0;
        chk_pattern_q <= '0;
        chk_groups_q  <= '0;
        if (tbl_interval_q == table_last_index) begin
          tbl_done_q <= 1'b1;
        end else begin
          tbl_interval_q <= tbl_interval_q + 1'b1;
        end
      end

      if (issue_key) begin
        tbl_left_q <= tbl_left_q - 1'b1;
      end
      if (issue_key || issue_word) begin
        tbl_addr_q <= tbl_addr_q + 1'b1;
      end

      if (rsp_key) begin
        chk_pattern_q <= rsp_pattern;
        if (rsp_same_pattern) begin
          chk_groups_q <= chk_groups_q | rsp_group_bit;
        end else begin
          chk_groups_q <= rsp_group_bit;
        end
      end
    end
  end

  // Entry hold
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_busy_q     <= 1'b0;
      hold_word_due_q <= 1'b0;
      hold_full_q     <= 1'b0;
      hold_next_q     <= 1'b0;
    end else if (table_start || table_stop) begin
      hold_busy_q     <= 1'b0;
      hold_word_due_q <= 1'b0;
      hold_full_q     <= 1'b0;
      hold_next_q     <= 1'b0;
    end else begin
      if (issue_key) begin
        hold_word_due_q <= 1'b1;
      end else if (issue_word) begin
        hold_word_due_q <= 1'b0;
      end

      if (rsp_word) begin
        hold_full_q <= 1'b1;
      end

      if (hold_push) begin
        hold_full_q <= 1'b0;
      end

      if (issue_key) begin
        hold_busy_q <= 1'b1;
      end else if (hold_push && !hold_next_q) begin
        hold_busy_q <= 1'b0;
      end

      if (hold_push) begin
        hold_next_q <= 1'b0;
      end else if (issue_key && hold_busy_q) begin
        hold_next_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_key) begin
      hold_entry_q.interval <= tbl_interval_q;
      hold_entry_q.pattern  <= rsp_pattern;
      hold_entry_q.group    <= rsp_group;
    end
    if (rsp_word) begin
      hold_entry_q.word <= table_rsp_data;
    end
  end

  // Stage mirror and push register
  logic            stage_clear_q;
  logic            stage_push_q;
  override_entry_t stage_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mirror_valid_q <= 1'b0;
      mirror_key_q   <= '0;
      stage_clear_q  <= 1'b0;
      stage_push_q   <= 1'b0;
    end else begin
      stage_clear_q <= table_start || table_stop;
      stage_push_q  <= hold_push && !table_start && !table_stop;
      if (table_start || table_stop) begin
        mirror_valid_q <= 1'b0;
      end else if (hold_push) begin
        mirror_valid_q <= 1'b1;
        mirror_key_q   <= hold_key;
      end else if (mirror_consume) begin
        mirror_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hold_push) begin
      stage_entry_q <= hold_entry_q;
    end
  end

  assign store_xmask_stage.clear = stage_clear_q;
  assign store_xmask_stage.push  = stage_push_q;
  assign store_xmask_stage.entry = stage_entry_q;

  // Diagnostic words
  logic diag_latch;
  logic diag_deliver;

  assign diag_latch = tbl_latch && diag_run_q && !diag_base_valid_q &&
      (tbl_interval_q == diag_interval_q);
  assign diag_deliver = unload_start && diag_full_q &&
      (unload_key == {diag_interval_q, diag_pattern_q});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_run_q           <= 1'b0;
      diag_interval_q      <= '0;
      diag_base_valid_q    <= 1'b0;
      diag_off_q           <= 1'b0;
      diag_base_q          <= '0;
      diag_next_q          <= '0;
      diag_requested_all_q <= 1'b0;
      diag_busy_q          <= 1'b0;
      diag_full_q          <= 1'b0;
    end else if (table_start || table_stop) begin
      diag_run_q           <= table_start && table_diag;
      diag_interval_q      <= table_first_index;
      diag_base_valid_q    <= 1'b0;
      diag_next_q          <= '0;
      diag_requested_all_q <= 1'b0;
      diag_busy_q          <= 1'b0;
      diag_full_q          <= 1'b0;
    end else begin
      if (diag_latch) begin
        diag_base_valid_q <= 1'b1;
        diag_off_q        <= desc_diag_addr == '0;
        diag_base_q       <= desc_diag_addr;
      end

      if (issue_diag) begin
        diag_busy_q <= 1'b1;
        diag_next_q <= diag_next_q + 1'b1;
        if (diag_next_q == table_pattern_last) begin
          diag_requested_all_q <= 1'b1;
        end
      end

      if (rsp_diag) begin
        diag_full_q <= 1'b1;
      end else if (diag_deliver) begin
        diag_busy_q <= 1'b0;
        diag_full_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_diag) begin
      diag_pattern_q <= diag_next_q;
    end
    if (rsp_diag) begin
      diag_word_q <= table_rsp_data;
    end
  end

  // Diagnostic word out, one cycle per pattern
  logic                  diag_out_valid_q;
  logic [INTERVAL_W-1:0] diag_out_interval_q;
  logic [ PATTERN_W-1:0] diag_out_pattern_q;
  logic [OTP_DATA_W-1:0] diag_out_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_out_valid_q <= 1'b0;
    end else begin
      diag_out_valid_q <= diag_deliver && !table_start && !table_stop;
    end
  end

  always_ff @(posedge clk) begin
    if (diag_deliver) begin
      diag_out_interval_q <= diag_interval_q;
      diag_out_pattern_q  <= diag_pattern_q;
      diag_out_word_q     <= diag_word_q;
    end
  end

  assign store_diag_word.valid    = diag_out_valid_q;
  assign store_diag_word.interval = diag_out_interval_q;
  assign store_diag_word.pattern  = diag_out_pattern_q;
  assign store_diag_word.word     = diag_out_word_q;

  // Staged test for the pattern that the next window unloads
  // Every entry below the floor key has been pushed, because the table is
  // sorted and the floor is the pattern of the newest entry checked.
  logic [KeyW-1:0] next_key;
  logic            entries_staged;
  logic            diag_staged;

  assign next_key = {table_unload_next.interval, table_unload_next.pattern};
  assign entries_staged = tbl_done_q || (next_key < {tbl_interval_q, chk_pattern_q});
  assign diag_staged = !diag_run_q || (diag_base_valid_q && diag_off_q) ||
      (table_unload_next.interval != diag_interval_q) ||
      (diag_full_q && (diag_pattern_q == table_unload_next.pattern));

  assign table_unload_staged = !table_unload_next.valid || (entries_staged && diag_staged);

endmodule
