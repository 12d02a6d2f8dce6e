// Instruction fetch with a branch target buffer and a fetch queue
//
// One fetch is outstanding at a time. The next fetch address comes from the
// branch target buffer, which is looked up with the address being requested,
// and a redirect from execute flushes the queue and discards a fetch in flight.
module uvl_rp_fetch
  import uvl_rp_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    output logic             ifetch_req,
    output logic  [XLEN-1:2] ifetch_addr,
    input  logic             ifetch_valid,
    input  word_t            ifetch_data,
    input  logic             redirect_valid,
    input  logic  [XLEN-1:2] redirect_pc,
    input  logic             btb_update_valid,
    input  logic             btb_update_taken,
    input  logic  [XLEN-1:2] btb_update_pc,
    input  logic  [XLEN-1:2] btb_update_target,
    output logic             fetch_valid,
    output word_t            fetch_instruction,
    output logic  [XLEN-1:2] fetch_pc,
    output logic             fetch_predicted_taken,
    output logic  [XLEN-1:2] fetch_predicted_target,
    input  logic             fetch_pop,
    input  logic             tp_btb_load,
    input  logic             tp_btb_tag,
    input  logic             tp_fetch_valid,
    input  logic             tp_queue_load
);

  localparam int unsigned BTB_INDEX_WIDTH = $clog2(BTB_ENTRIES);
  localparam int unsigned QUEUE_INDEX_WIDTH = $clog2(FETCH_DEPTH);

  typedef struct packed {
    logic                     valid;
    logic [BTB_TAG_WIDTH-1:0] tag;
    logic [XLEN-1:2]          target;
  } btb_entry_t;

  typedef struct packed {
    word_t           instruction;
    logic [XLEN-1:2] pc;
    logic            predicted_taken;
    logic [XLEN-1:2] predicted_target;
  } queue_entry_t;

  // Registered instruction port
  logic  response_valid_q;
  word_t response_data_q;

  // Control point: the instruction port is held idle in test, so it answers
  logic  response_valid;

  assign response_valid = ifetch_valid || tp_fetch_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_valid_q <= 1'b0;
      response_data_q  <= '0;
    end else begin
      response_valid_q <= response_valid;
      if (response_valid) response_data_q <= ifetch_data;
    end
  end

  // Branch target buffer lookup on the address being requested
  btb_entry_t [    BTB_ENTRIES-1:0] btb_q;
  logic       [           XLEN-1:2] pc_q;
  logic       [BTB_INDEX_WIDTH-1:0] lookup_index;
  logic       [  BTB_TAG_WIDTH-1:0] lookup_tag;
  btb_entry_t                       lookup_entry;
  logic                             lookup_hit;

  assign lookup_index = pc_q[BTB_INDEX_WIDTH+1:2];
  assign lookup_tag   = pc_q[BTB_INDEX_WIDTH+BTB_TAG_WIDTH+1:BTB_INDEX_WIDTH+2];
  assign lookup_entry = btb_q[lookup_index];
  logic tag_match;

  // Control point on the 10-bit partial tag compare
  assign tag_match  = (lookup_entry.tag == lookup_tag) || tp_btb_tag;
  assign lookup_hit = lookup_entry.valid && tag_match;

  // Update from execute
  logic [BTB_INDEX_WIDTH-1:0] update_index;

  assign update_index = btb_update_pc[BTB_INDEX_WIDTH+1:2];

  logic [BTB_ENTRIES-1:0] btb_load;

  for (genvar entry = 0; entry < BTB_ENTRIES; entry++) begin : g_btb
    assign btb_load[entry] = (btb_update_valid && update_index == BTB_INDEX_WIDTH'(entry)) || tp_btb_load;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        btb_q[entry] <= '0;
      end else if (btb_load[entry]) begin
        btb_q[entry].valid  <= btb_update_taken;
        btb_q[entry].tag    <= btb_update_pc[BTB_INDEX_WIDTH+BTB_TAG_WIDTH+1:BTB_INDEX_WIDTH+2];
        btb_q[entry].target <= btb_update_target;
      end
    end
  end

  // Queue state
  queue_entry_t [      FETCH_DEPTH-1:0] queue_q;
  logic         [QUEUE_INDEX_WIDTH-1:0] head_q;
  logic         [QUEUE_INDEX_WIDTH-1:0] tail_q;
  logic         [  QUEUE_INDEX_WIDTH:0] count_q;
  logic                                 pending_q;
  logic                                 discard_q;
  logic         [             XLEN-1:2] pending_pc_q;
  logic                                 pending_predicted_q;
  logic         [             XLEN-1:2] pending_target_q;
  logic                                 request;
  logic                                 push;
  logic                                 pop;

  // A request needs room for its answer after everything already in flight
  assign request = !pending_q && !redirect_valid &&
      (count_q + (QUEUE_INDEX_WIDTH + 1)'(response_valid_q) < (QUEUE_INDEX_WIDTH + 1)'(FETCH_DEPTH));
  assign push = response_valid_q && !discard_q && !redirect_valid;
  assign pop = fetch_pop && (count_q != '0) && !redirect_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_q <= '0;
    end else if (redirect_valid) begin
      pc_q <= redirect_pc;
    end else if (request) begin
      pc_q <= lookup_hit ? lookup_entry.target : pc_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      discard_q <= 1'b0;
    end else begin
      if (request) begin
        pending_q <= 1'b1;
      end else if (response_valid_q) begin
        pending_q <= 1'b0;
      end
      if (redirect_valid && pending_q && !response_valid_q) begin
        discard_q <= 1'b1;
      end else if (response_valid_q) begin
        discard_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_pc_q        <= '0;
      pending_predicted_q <= 1'b0;
      pending_target_q    <= '0;
    end else if (request) begin
      pending_pc_q        <= pc_q;
      pending_predicted_q <= lookup_hit;
      pending_target_q    <= lookup_entry.target;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ifetch_req  <= 1'b0;
      ifetch_addr <= '0;
    end else begin
      ifetch_req <= request;
      if (request) ifetch_addr <= pc_q;
    end
  end

  logic [FETCH_DEPTH-1:0] queue_load;

  for (genvar slot = 0; slot < FETCH_DEPTH; slot++) begin : g_queue
    assign queue_load[slot] = (push && tail_q == QUEUE_INDEX_WIDTH'(slot)) || tp_queue_load;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_q[slot] <= '0;
      end else if (queue_load[slot]) begin
        queue_q[slot] <= '{
            instruction: response_data_q,
            pc: pending_pc_q,
            predicted_taken: pending_predicted_q,
            predicted_target: pending_target_q
        };
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (redirect_valid) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) tail_q <= tail_q + 1'b1;
      if (pop) head_q <= head_q + 1'b1;
      count_q <= count_q + (QUEUE_INDEX_WIDTH + 1)'(push) - (QUEUE_INDEX_WIDTH + 1)'(pop);
    end
  end

  assign fetch_valid            = (count_q != '0);
  assign fetch_instruction      = queue_q[head_q].instruction;
  assign fetch_pc               = queue_q[head_q].pc;
  assign fetch_predicted_taken  = queue_q[head_q].predicted_taken;
  assign fetch_predicted_target = queue_q[head_q].predicted_target;

endmodule
