// Memory stage: store buffer with load forwarding and the load port
//
// Stores retire into the store buffer, which drains in order to the bus. A load
// that hits exactly one buffered store covering its bytes takes the data from
// it, a load that overlaps any other way waits for the buffer to drain, and
// every other load goes to the bus ahead of the waiting stores.
module uvl_rp_lsu
  import uvl_rp_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  memory_stage_t execute_stage,
    input  logic          execute_enable,
    output logic          memory_stall,
    output memory_stage_t memory_stage,
    output logic          writeback_valid,
    output reg_index_t    writeback_rd,
    output word_t         writeback_data,
    output logic          request_valid,
    output bus_request_t  request,
    input  logic          request_ready,
    input  logic          response_valid,
    input  bus_response_t response,
    output logic          response_pop,
    output logic          bus_error
);

  localparam int unsigned STORE_INDEX_WIDTH = $clog2(STORE_DEPTH);
  localparam logic [1:0] TAG_LOAD = 2'd0;
  localparam logic [1:0] TAG_STORE = 2'd1;

  typedef struct packed {
    logic            valid;
    logic [XLEN-1:2] addr;
    word_t           data;
    logic [3:0]      strobe;
  } store_entry_t;

  typedef enum logic [2:0] {
    LOAD_IDLE    = 3'b001,
    LOAD_REQUEST = 3'b010,
    LOAD_WAIT    = 3'b100
  } load_state_e;

  memory_stage_t stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else if (execute_enable) begin
      stage_q <= execute_stage;
    end else if (!memory_stall) begin
      stage_q.valid <= 1'b0;
    end
  end

  // Byte lanes of the access
  logic  [3:0] access_strobe;
  word_t       store_lanes;

  assign access_strobe = stage_q.byte_access ? (4'b0001 << stage_q.result[1:0]) : 4'b1111;
  assign store_lanes   = stage_q.byte_access ? {4{stage_q.store_data[7:0]}} : stage_q.store_data;

  // Store buffer
  store_entry_t [      STORE_DEPTH-1:0] buffer_q;
  logic         [STORE_INDEX_WIDTH-1:0] buffer_head_q;
  logic         [STORE_INDEX_WIDTH-1:0] buffer_tail_q;
  logic                                 buffer_full;
  logic                                 buffer_push;
  logic                                 buffer_pop;

  assign buffer_full = buffer_q[buffer_tail_q].valid;

  // Forwarding
  logic  [STORE_DEPTH-1:0] match;
  logic  [STORE_DEPTH-1:0] covers;
  logic                    forward_one;
  logic                    overlap_wait;
  word_t                   forward_data;

  always_comb begin
    forward_data = '0;
    for (int entry = 0; entry < STORE_DEPTH; entry++) begin
      match[entry]  = buffer_q[entry].valid && (buffer_q[entry].addr == stage_q.result[XLEN-1:2]);
      covers[entry] = ((buffer_q[entry].strobe & access_strobe) == access_strobe);
      if (match[entry]) forward_data = forward_data | buffer_q[entry].data;
    end
  end

  assign forward_one  = ($countones(match) == 1) && ((match & covers) != '0);
  assign overlap_wait = (match != '0) && !forward_one;

  // Load port
  load_state_e load_state_q;
  word_t       load_data_q;
  logic        load_done;
  logic        load_finished_q;
  logic        load_request;
  logic        is_load;
  logic        is_store;

  assign is_load = stage_q.valid && stage_q.load;
  assign is_store = stage_q.valid && stage_q.store;
  assign load_request = (load_state_q == LOAD_REQUEST) && !overlap_wait;
  assign load_done = is_load && (forward_one || (load_state_q == LOAD_WAIT &&
      response_valid && response.tag == TAG_LOAD));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_state_q <= LOAD_IDLE;
    end else begin
      unique case (load_state_q)
        LOAD_IDLE:    if (is_load && !forward_one && !load_finished_q) load_state_q <= LOAD_REQUEST;
        LOAD_REQUEST: if (load_request && request_ready) load_state_q <= LOAD_WAIT;
        LOAD_WAIT:    if (response_valid && response.tag == TAG_LOAD) load_state_q <= LOAD_IDLE;
        default:      load_state_q <= LOAD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_data_q <= '0;
    end else if (load_done && !load_finished_q) begin
      load_data_q <= forward_one ? forward_data : response.data;
    end
  end

  // Buffer push, and drain when the load port does not need the bus
  assign buffer_push = is_store && !buffer_full;
  assign buffer_pop  = buffer_q[buffer_head_q].valid && !load_request && request_ready;

  for (genvar entry = 0; entry < STORE_DEPTH; entry++) begin : g_buffer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buffer_q[entry] <= '0;
      end else if (buffer_push && buffer_tail_q == STORE_INDEX_WIDTH'(entry)) begin
        buffer_q[entry] <= '{
            valid: 1'b1,
            addr: stage_q.result[XLEN-1:2],
            data: store_lanes,
            strobe: access_strobe
        };
      end else if (buffer_pop && buffer_head_q == STORE_INDEX_WIDTH'(entry)) begin
        buffer_q[entry].valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_head_q <= '0;
      buffer_tail_q <= '0;
    end else begin
      if (buffer_push) buffer_tail_q <= buffer_tail_q + 1'b1;
      if (buffer_pop) buffer_head_q <= buffer_head_q + 1'b1;
    end
  end

  // Bus request
  always_comb begin
    request_valid = load_request || buffer_q[buffer_head_q].valid;
    if (load_request) begin
      request = '{
          addr: stage_q.result[XLEN-1:2],
          data: '0,
          strobe: access_strobe,
          write: 1'b0,
          tag: TAG_LOAD
      };
    end else begin
      request = '{
          addr: buffer_q[buffer_head_q].addr,
          data: buffer_q[buffer_head_q].data,
          strobe: buffer_q[buffer_head_q].strobe,
          write: 1'b1,
          tag: TAG_STORE
      };
    end
  end

  assign response_pop = response_valid;
  assign bus_error    = response_valid && response.error;

  // Stage completion
  logic  [7:0] load_byte;
  word_t       load_result;

  assign load_byte   = load_data_q[8*stage_q.result[1:0]+:8];
  assign load_result = stage_q.byte_access ? {24'h000000, load_byte} : load_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_finished_q <= 1'b0;
    end else if (!memory_stall) begin
      load_finished_q <= 1'b0;
    end else if (load_done) begin
      load_finished_q <= 1'b1;
    end
  end

  // A load completes the cycle after its data arrives
  assign memory_stall    = (is_load && !load_finished_q) || (is_store && buffer_full);
  assign memory_stage    = stage_q;
  assign writeback_valid = stage_q.valid && stage_q.writes_rd && !memory_stall;
  assign writeback_rd    = stage_q.rd;
  assign writeback_data  = stage_q.load ? load_result : stage_q.result;

endmodule
