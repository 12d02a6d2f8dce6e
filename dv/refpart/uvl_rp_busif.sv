// Domain B bus interface: one transaction at a time from the bridge or the DMA
//
// The bridge has priority. Addresses with the top nibble 0xF go to the local
// peripheral registers, everything else to the external bus, whose ports are
// registered both ways. Every external transaction is offered to the trace.
module uvl_rp_busif
  import uvl_rp_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     bridge_request_valid,
    input  bus_request_t             bridge_request,
    output logic                     bridge_request_pop,
    output logic                     bridge_response_push,
    output bus_response_t            bridge_response,
    input  logic                     bridge_response_ready,
    input  logic                     dma_request_valid,
    input  bus_request_t             dma_request,
    output logic                     dma_request_accept,
    output logic                     dma_response_valid,
    output bus_response_t            dma_response,
    output logic                     periph_valid,
    output logic                     periph_write,
    output logic          [     8:2] periph_addr,
    output word_t                    periph_data,
    output logic          [     3:0] periph_strobe,
    input  word_t                    periph_read_data,
    input  logic                     periph_error,
    output logic                     trace_push,
    output word_t                    trace_entry,
    output logic                     bus_req_valid,
    output logic          [XLEN-1:2] bus_req_addr,
    output word_t                    bus_req_wdata,
    output logic          [     3:0] bus_req_strobe,
    output logic                     bus_req_write,
    input  logic                     bus_req_ready,
    input  logic                     bus_rsp_valid,
    input  word_t                    bus_rsp_data,
    input  logic                     bus_rsp_error,
    input  logic                     tp_local,
    input  logic                     tp_handshake
);

  localparam logic [3:0] LOCAL_REGION = 4'hF;

  typedef enum logic [4:0] {
    BUS_IDLE    = 5'b00001,
    BUS_LOCAL   = 5'b00010,
    BUS_REQUEST = 5'b00100,
    BUS_WAIT    = 5'b01000,
    BUS_RESPOND = 5'b10000
  } bus_state_e;

  bus_state_e   state_q;
  bus_request_t current_q;
  logic         from_dma_q;
  word_t        response_data_q;
  logic         response_error_q;

  // Registered external inputs. The bus is held idle in test, so control
  // points make it accept and answer.
  logic         request_ready;
  logic         response_valid;

  assign request_ready  = bus_req_ready || tp_handshake;
  assign response_valid = bus_rsp_valid || tp_handshake;

  logic  req_ready_q;
  logic  rsp_valid_q;
  word_t rsp_data_q;
  logic  rsp_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ready_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_data_q  <= '0;
      rsp_error_q <= 1'b0;
    end else begin
      req_ready_q <= request_ready;
      rsp_valid_q <= response_valid;
      if (response_valid) begin
        rsp_data_q  <= bus_rsp_data;
        rsp_error_q <= bus_rsp_error;
      end
    end
  end

  // Source selection
  logic         take_bridge;
  logic         take_dma;
  bus_request_t selected;
  logic         selected_local;

  assign take_bridge        = (state_q == BUS_IDLE) && bridge_request_valid;
  assign take_dma           = (state_q == BUS_IDLE) && !bridge_request_valid && dma_request_valid;
  assign selected           = take_bridge ? bridge_request : dma_request;
  assign selected_local     = (selected.addr[XLEN-1:XLEN-4] == LOCAL_REGION);

  assign bridge_request_pop = take_bridge;
  assign dma_request_accept = take_dma;

  logic respond_done;
  logic local_access;

  assign local_access = (state_q == BUS_LOCAL) || tp_local;

  assign respond_done = (state_q == BUS_RESPOND) && (from_dma_q || bridge_response_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BUS_IDLE;
    end else begin
      unique case (state_q)
        BUS_IDLE: if (take_bridge || take_dma) state_q <= selected_local ? BUS_LOCAL : BUS_REQUEST;
        BUS_LOCAL: state_q <= BUS_RESPOND;
        BUS_REQUEST: if (req_ready_q) state_q <= BUS_WAIT;
        BUS_WAIT: if (rsp_valid_q) state_q <= BUS_RESPOND;
        BUS_RESPOND: if (respond_done) state_q <= BUS_IDLE;
        default: state_q <= BUS_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q  <= '0;
      from_dma_q <= 1'b0;
    end else if (take_bridge || take_dma) begin
      current_q  <= selected;
      from_dma_q <= take_dma;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_data_q  <= '0;
      response_error_q <= 1'b0;
    end else if (local_access) begin
      response_data_q  <= periph_read_data;
      response_error_q <= periph_error;
    end else if (state_q == BUS_WAIT && rsp_valid_q) begin
      response_data_q  <= rsp_data_q;
      response_error_q <= rsp_error_q;
    end
  end

  // Local registers. A control point makes every cycle a local access, which
  // writes the peripherals and captures their read data.
  assign periph_valid  = local_access;
  assign periph_write  = current_q.write;
  assign periph_addr   = current_q.addr[8:2];
  assign periph_data   = current_q.data;
  assign periph_strobe = current_q.strobe;

  // External request, held until the registered ready is seen
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_req_valid  <= 1'b0;
      bus_req_addr   <= '0;
      bus_req_wdata  <= '0;
      bus_req_strobe <= '0;
      bus_req_write  <= 1'b0;
    end else begin
      bus_req_valid <= (state_q == BUS_REQUEST) && !req_ready_q;
      if (state_q == BUS_IDLE && (take_bridge || take_dma)) begin
        bus_req_addr   <= selected.addr;
        bus_req_wdata  <= selected.data;
        bus_req_strobe <= selected.strobe;
        bus_req_write  <= selected.write;
      end
    end
  end

  // Responses
  assign bridge_response_push = (state_q == BUS_RESPOND) && !from_dma_q;
  assign bridge_response = '{data: response_data_q, error: response_error_q, tag: current_q.tag};
  assign dma_response_valid = (state_q == BUS_RESPOND) && from_dma_q;
  assign dma_response = '{data: response_data_q, error: response_error_q, tag: current_q.tag};

  assign trace_push = (state_q == BUS_WAIT) && rsp_valid_q;
  assign trace_entry = {current_q.addr, current_q.write, rsp_error_q};

endmodule
