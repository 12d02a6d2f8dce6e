// Response register, X-mask, two-level XOR compactor and tester framing
//
// Stage 0 registers chain_so and its window tag on the sequencer's sample.
// Stage 1 masks the 512 responses, folds them into 64 MISR inputs through the
// weight-3 columns and into the 32 diagnostic group parities, whose XOR goes
// with the word as its parity. Stage 2 folds the 64 inputs into the 8 tester
// values, which in manufacturing mode travel down a delay line to the
// tester_so register and are shown there for one slot, two slots after their
// sample. The sync words of the warm-up slots go into the same register.
// Every register on the way carries a parity bit predicted in front of it,
// checked in every cycle of both modes, and a mismatch is kept until reset
// as check_error for the MISR's parity error.
module uvl_compact
  import uvl_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic          [  NUM_CHAINS-1:0] chain_so,
    input  seq_unload_t                      seq_unload_tag,
    input  logic          [  NUM_CHAINS-1:0] xmask_compact_mask,
    input  mode_e                            access_compact_mode,
    input  seq_tester_t                      seq_tester_frame,
    output compact_misr_t                    compact_misr_data,
    output compact_diag_t                    compact_diag_parity,
    output logic          [NUM_CHANNELS-1:0] tester_so
);

  localparam int unsigned CP_TAPS = 3;

  // Cycles from stage 2 to tester_so: the value sampled at E_n - 1 is in
  // stage 2 after E_n + 1 and must reach tester_so at E_(n+2) + 2
  localparam int unsigned TESTER_DELAY = SLOT_CYCLES * TESTER_OUT_LATENCY_SLOTS;
  localparam int unsigned SHOW_CYCLES_W = SLOT_PHASE_W;
  localparam logic SYNC_PARITY_EVEN = ^SYNC_WORD_EVEN;
  localparam logic SYNC_PARITY_ODD = ^SYNC_WORD_ODD;

  logic mode_mfg;

  assign mode_mfg = access_compact_mode == MODE_MFG;

  // Stage 0
  // The sample enable is what makes chain_so a two-cycle path, so this
  // register must hold between samples. The parity of chain_so is taken in
  // front of it, within the same two cycles.
  logic     [NUM_CHAINS-1:0] compact_chain_so_s0_q;
  logic                      compact_chain_parity_s0_q;
  logic                      compact_valid_s0_q;
  logic                      compact_loaded_s0_q;
  win_tag_t                  compact_tag_s0_q;
  logic                      compact_tag_parity_s0_q;

  always_ff @(posedge clk) begin
    if (seq_unload_tag.sample) begin
      compact_chain_so_s0_q     <= chain_so;
      compact_chain_parity_s0_q <= ^chain_so;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compact_valid_s0_q <= 1'b0;
    end else begin
      compact_valid_s0_q <= seq_unload_tag.sample;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compact_loaded_s0_q     <= 1'b0;
      compact_tag_s0_q        <= '0;
      compact_tag_parity_s0_q <= 1'b0;
    end else if (seq_unload_tag.sample) begin
      compact_loaded_s0_q     <= 1'b1;
      compact_tag_s0_q        <= seq_unload_tag.tag;
      compact_tag_parity_s0_q <= ^seq_unload_tag.tag;
    end
  end

  // Stage 1
  // Stages 1 and 2 load in every cycle. Their readers take them only with the
  // valid bit, one and two cycles after a sample, when they hold that
  // sample's values with or without an enable.
  logic     [     NUM_CHAINS-1:0] compact_masked_s1;
  logic     [         MISR_W-1:0] compact_space_s1;
  logic     [NUM_DIAG_GROUPS-1:0] compact_parity_s1;
  logic     [         MISR_W-1:0] compact_space_s1_q;
  logic     [NUM_DIAG_GROUPS-1:0] compact_parity_s1_q;
  logic                           compact_word_parity_s1;
  logic                           compact_valid_s1_q;
  logic                           compact_loaded_s1_q;
  win_tag_t                       compact_tag_s1_q;
  logic                           compact_tag_parity_s1_q;

  assign compact_masked_s1 = compact_chain_so_s0_q & ~xmask_compact_mask;

  always_comb begin
    compact_space_s1 = '0;
    for (int unsigned chain = 0; chain < NUM_CHAINS; chain++) begin
      for (int unsigned tap = 0; tap < CP_TAPS; tap++) begin
        compact_space_s1[cp_tap(chain, tap)] ^= compact_masked_s1[chain];
      end
    end
  end

  for (genvar group = 0; group < NUM_DIAG_GROUPS; group++) begin : g_parity
    assign compact_parity_s1[group] = ^compact_masked_s1[group*DIAG_GROUP_W+:DIAG_GROUP_W];
  end

  always_ff @(posedge clk) begin
    compact_space_s1_q  <= compact_space_s1;
    compact_parity_s1_q <= compact_parity_s1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compact_valid_s1_q <= 1'b0;
    end else begin
      compact_valid_s1_q <= compact_valid_s0_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compact_loaded_s1_q     <= 1'b0;
      compact_tag_s1_q        <= '0;
      compact_tag_parity_s1_q <= 1'b0;
    end else begin
      compact_loaded_s1_q     <= compact_loaded_s0_q;
      compact_tag_s1_q        <= compact_tag_s0_q;
      compact_tag_parity_s1_q <= compact_tag_parity_s0_q;
    end
  end

  // The word's parity comes from the group parity tree, not from the word,
  // so the parity checks here and in the MISR also cover the column trees.
  assign compact_word_parity_s1       = ^compact_parity_s1_q;

  assign compact_misr_data.valid      = compact_valid_s1_q;
  assign compact_misr_data.data       = compact_space_s1_q;
  assign compact_misr_data.parity     = compact_word_parity_s1;
  assign compact_misr_data.tag        = compact_tag_s1_q;
  assign compact_misr_data.tag_parity = compact_tag_parity_s1_q;

  assign compact_diag_parity.valid    = compact_valid_s1_q;
  assign compact_diag_parity.parity   = compact_parity_s1_q;
  assign compact_diag_parity.tag      = compact_tag_s1_q;

  // Stage 2
  // The tester values and their parity run in both modes, so that a BIST
  // run checks this stage and the delay line as well.
  logic [NUM_CHANNELS-1:0] compact_tester_s2;
  logic [NUM_CHANNELS-1:0] compact_tester_s2_q;
  logic                    compact_tester_parity_s2_q;
  logic                    compact_tester_valid_s2_q;
  logic                    compact_loaded_s2_q;

  always_comb begin
    compact_tester_s2 = '0;
    for (int unsigned misr_bit = 0; misr_bit < MISR_W; misr_bit++) begin
      compact_tester_s2[tester_tap(misr_bit)] ^= compact_space_s1_q[misr_bit];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compact_tester_valid_s2_q <= 1'b0;
      compact_loaded_s2_q       <= 1'b0;
    end else begin
      compact_tester_valid_s2_q <= compact_valid_s1_q && compact_tag_s1_q.unload_valid && mode_mfg;
      compact_loaded_s2_q       <= compact_loaded_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    compact_tester_s2_q        <= compact_tester_s2;
    compact_tester_parity_s2_q <= compact_word_parity_s1;
  end

  // Delay line to the tester slot
  logic [TESTER_DELAY-1:0]                   compact_delay_valid_q;
  logic [TESTER_DELAY-1:0]                   compact_delay_loaded_q;
  logic [TESTER_DELAY-1:0][NUM_CHANNELS-1:0] compact_delay_data_q;
  logic [TESTER_DELAY-1:0]                   compact_delay_parity_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compact_delay_valid_q  <= '0;
      compact_delay_loaded_q <= '0;
    end else begin
      compact_delay_valid_q <= {compact_delay_valid_q[TESTER_DELAY-2:0], compact_tester_valid_s2_q};
      compact_delay_loaded_q <= {compact_delay_loaded_q[TESTER_DELAY-2:0], compact_loaded_s2_q};
    end
  end

  always_ff @(posedge clk) begin
    compact_delay_data_q <= {compact_delay_data_q[TESTER_DELAY-2:0], compact_tester_s2_q};
    compact_delay_parity_q <= {
      compact_delay_parity_q[TESTER_DELAY-2:0], compact_tester_parity_s2_q
    };
  end

  // Tester outputs, each value or sync word shown for one slot
  logic                     compact_sync;
  logic                     compact_show;
  logic [ NUM_CHANNELS-1:0] tester_so_q;
  logic                     compact_tester_so_parity_q;
  logic [SHOW_CYCLES_W-1:0] compact_show_left_q;

  assign compact_sync = seq_tester_frame.sync && mode_mfg;
  assign compact_show = compact_delay_valid_q[TESTER_DELAY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tester_so_q                <= '0;
      compact_tester_so_parity_q <= 1'b0;
      compact_show_left_q        <= '0;
    end else if (compact_sync) begin
      tester_so_q                <= seq_tester_frame.odd ? SYNC_WORD_ODD : SYNC_WORD_EVEN;
      compact_tester_so_parity_q <= seq_tester_frame.odd ? SYNC_PARITY_ODD : SYNC_PARITY_EVEN;
      compact_show_left_q        <= SHOW_CYCLES_W'(SLOT_CYCLES - 1);
    end else if (compact_show) begin
      tester_so_q                <= compact_delay_data_q[TESTER_DELAY-1];
      compact_tester_so_parity_q <= compact_delay_parity_q[TESTER_DELAY-1];
      compact_show_left_q        <= SHOW_CYCLES_W'(SLOT_CYCLES - 1);
    end else if (compact_show_left_q != '0) begin
      compact_show_left_q <= compact_show_left_q - 1'b1;
    end else begin
      tester_so_q                <= '0;
      compact_tester_so_parity_q <= 1'b0;
    end
  end

  assign tester_so = tester_so_q;

  // Parity checks
  // The data registers are not reset. Until its first load each holds a value
  // that a 4-state simulation shows as X, so its check waits for that load.
  logic compact_chain_error_s0;
  logic compact_tag_error_s0;
  logic compact_word_error_s1;
  logic compact_tag_error_s1;
  logic compact_tester_error_s2;
  logic compact_delay_error;
  logic compact_tester_so_error;
  logic compact_check_error_q;

  assign compact_chain_error_s0 = compact_loaded_s0_q
                                & ((^compact_chain_so_s0_q) ^ compact_chain_parity_s0_q);
  assign compact_tag_error_s0 = (^compact_tag_s0_q) ^ compact_tag_parity_s0_q;
  assign compact_word_error_s1 = compact_loaded_s1_q
                               & ((^compact_space_s1_q) ^ compact_word_parity_s1);
  assign compact_tag_error_s1 = (^compact_tag_s1_q) ^ compact_tag_parity_s1_q;
  assign compact_tester_error_s2 = compact_loaded_s2_q
                                 & ((^compact_tester_s2_q) ^ compact_tester_parity_s2_q);
  assign compact_delay_error = compact_delay_loaded_q[TESTER_DELAY-1]
                             & ((^compact_delay_data_q[TESTER_DELAY-1])
                                ^ compact_delay_parity_q[TESTER_DELAY-1]);
  assign compact_tester_so_error = (^tester_so_q) ^ compact_tester_so_parity_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compact_check_error_q <= 1'b0;
    end else if (compact_chain_error_s0 || compact_tag_error_s0 || compact_word_error_s1
                 || compact_tag_error_s1 || compact_tester_error_s2 || compact_delay_error
                 || compact_tester_so_error) begin
      compact_check_error_q <= 1'b1;
    end
  end

  assign compact_misr_data.check_error = compact_check_error_q;

endmodule
