// Sequencer window counters, unload tag and warm-up count
//
// The counters name the slot that the next slot boundary decides: its shift
// within the window, the pattern being loaded and the pattern being unloaded.
// They move only on a decided slot or a retry. In manufacturing mode the first
// sixteen decided slots are the prelude, eight sync slots and then eight
// warm-up slots, which leave the counters alone. A diagnostic re-run is
// remembered here, so that every unload of the re-run's patterns carries the
// diag bit of the tag.
module uvl_seq_window
  import uvl_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           run_idle,
    input  logic                           mode_mfg,
    input  logic         [ INTERVAL_W-1:0] interval_last,
    input  logic         [  PATTERN_W-1:0] pattern_last,
    input  logic         [SHIFT_LEN_W-1:0] shift_last,
    input  logic                           decide_go,
    input  logic                           decide_retry,
    input  logic         [ INTERVAL_W-1:0] retry_interval,
    input  logic                           retry_diag,
    output logic                           slot_prelude,
    output logic                           slot_sync,
    output logic                           slot_sync_odd,
    output logic                           slot_first,
    output logic                           slot_last,
    output logic                           window_load,
    output logic                           window_flush,
    output logic                           window_unload_valid,
    output logic         [ INTERVAL_W-1:0] window_load_interval,
    output logic         [  PATTERN_W-1:0] window_load_pattern,
    output logic         [SHIFT_LEN_W-1:0] window_shift,
    output win_tag_t                       window_tag,
    output unload_next_t                   window_unload_next,
    output logic                           window_store_diag
);

  localparam int unsigned PRELUDE_SLOTS = SYNC_SLOTS + WARMUP_SLOTS;
  localparam int unsigned PRELUDE_W = $clog2(PRELUDE_SLOTS);

  // Sync and warm-up slots
  logic                 prelude_active_q;
  logic [PRELUDE_W-1:0] prelude_count_q;
  logic                 slot_window;

  assign slot_prelude  = prelude_active_q && mode_mfg;
  assign slot_sync     = slot_prelude && (prelude_count_q < PRELUDE_W'(SYNC_SLOTS));
  assign slot_sync_odd = prelude_count_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prelude_active_q <= 1'b1;
      prelude_count_q  <= '0;
    end else if (run_idle) begin
      prelude_active_q <= 1'b1;
      prelude_count_q  <= '0;
    end else if (decide_go && slot_prelude) begin
      prelude_count_q <= prelude_count_q + 1'b1;
      if (prelude_count_q == PRELUDE_W'(PRELUDE_SLOTS - 1)) begin
        prelude_active_q <= 1'b0;
      end
    end
  end

  // Window counters
  logic [SHIFT_LEN_W-1:0] shift_count_q;
  logic [ INTERVAL_W-1:0] load_interval_q;
  logic [  PATTERN_W-1:0] load_pattern_q;
  logic                   unload_valid_q;
  logic [ INTERVAL_W-1:0] unload_interval_q;
  logic [  PATTERN_W-1:0] unload_pattern_q;
  logic                   flush_q;

  assign slot_window = decide_go && !slot_prelude;
  assign slot_first  = (shift_count_q == '0) && !slot_prelude;
  assign slot_last   = (shift_count_q == shift_last);
  assign window_load = slot_first && (load_pattern_q == '0) && !flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_count_q     <= '0;
      load_interval_q   <= '0;
      load_pattern_q    <= '0;
      unload_valid_q    <= 1'b0;
      unload_interval_q <= '0;
      unload_pattern_q  <= '0;
      flush_q           <= 1'b0;
    end else if (run_idle) begin
      shift_count_q     <= '0;
      load_interval_q   <= '0;
      load_pattern_q    <= '0;
      unload_valid_q    <= 1'b0;
      unload_interval_q <= '0;
      unload_pattern_q  <= '0;
      flush_q           <= 1'b0;
    end else if (decide_retry) begin
      shift_count_q   <= '0;
      load_interval_q <= retry_interval;
      load_pattern_q  <= '0;
      unload_valid_q  <= 1'b0;
      flush_q         <= 1'b0;
    end else if (slot_window) begin
      if (!slot_last) begin
        shift_count_q <= shift_count_q + 1'b1;
      end else begin
        shift_count_q <= '0;
        if (!flush_q) begin
          unload_valid_q    <= 1'b1;
          unload_interval_q <= load_interval_q;
          unload_pattern_q  <= load_pattern_q;
          if (load_pattern_q != pattern_last) begin
            load_pattern_q <= load_pattern_q + 1'b1;
          end else if (load_interval_q != interval_last) begin
            load_pattern_q  <= '0;
            load_interval_q <= load_interval_q + 1'b1;
          end else begin
            flush_q <= 1'b1;
          end
        end
      end
    end
  end

  // Diagnostic re-run
  // The re-run flag marks the unloads of the retried interval until the next
  // retry or the end of the run. The store's flag falls as soon as the next
  // window's unload leaves that interval, so it is high exactly while
  // unload_next names a pattern of the re-run, and from the restart on.
  logic                  diag_run_q;
  logic [INTERVAL_W-1:0] diag_interval_q;
  logic                  store_diag_q;
  logic                  unload_diag;

  assign unload_diag = diag_run_q && unload_valid_q && (unload_interval_q == diag_interval_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_run_q      <= 1'b0;
      diag_interval_q <= '0;
      store_diag_q    <= 1'b0;
    end else if (run_idle) begin
      diag_run_q      <= 1'b0;
      diag_interval_q <= '0;
      store_diag_q    <= 1'b0;
    end else if (decide_retry) begin
      diag_run_q      <= retry_diag;
      diag_interval_q <= retry_interval;
      store_diag_q    <= retry_diag;
    end else if (slot_window && slot_first && (flush_q || (load_interval_q != diag_interval_q))) begin
      store_diag_q <= 1'b0;
    end
  end

  // Pattern that the next window unloads
  unload_next_t unload_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unload_next_q <= '0;
    end else if (run_idle) begin
      unload_next_q <= '0;
    end else if (decide_retry) begin
      unload_next_q.valid <= 1'b0;
    end else if (slot_window && slot_first) begin
      unload_next_q.valid    <= !flush_q;
      unload_next_q.interval <= load_interval_q;
      unload_next_q.pattern  <= load_pattern_q;
    end
  end

  // Unload tag of the slot, held until the next slot is decided
  win_tag_t tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else if (slot_window) begin
      tag_q.unload_valid  <= unload_valid_q;
      tag_q.diag          <= unload_diag;
      tag_q.interval      <= unload_interval_q;
      tag_q.pattern       <= unload_pattern_q;
      tag_q.pattern_first <= (unload_pattern_q == '0);
      tag_q.pattern_last  <= (unload_pattern_q == pattern_last);
      tag_q.slot_first    <= (shift_count_q == '0);
      tag_q.slot_last     <= slot_last;
    end
  end

  assign window_flush         = flush_q;
  assign window_unload_valid  = unload_valid_q;
  assign window_load_interval = load_interval_q;
  assign window_load_pattern  = load_pattern_q;
  assign window_shift         = shift_count_q;
  assign window_tag           = tag_q;
  assign window_unload_next   = unload_next_q;
  assign window_store_diag    = store_diag_q;

endmodule
