// Request and response queues between domain A and domain B
//
// The clocks are synchronous (every clk_b edge is a clk_a edge), so the queues
// need no synchronizers. Each side owns its own pointer and reads the other
// side's pointer directly, and those paths are timed as ordinary paths between
// the two domains.
module uvl_rp_bridge
  import uvl_rp_pkg::*;
(
    input  logic          clk_a,
    input  logic          rst_a_n,
    input  logic          clk_b,
    input  logic          rst_b_n,
    input  logic          a_request_valid,
    input  bus_request_t  a_request,
    output logic          a_request_ready,
    output logic          a_response_valid,
    output bus_response_t a_response,
    input  logic          a_response_pop,
    output logic          b_request_valid,
    output bus_request_t  b_request,
    input  logic          b_request_pop,
    input  logic          b_response_push,
    input  bus_response_t b_response,
    output logic          b_response_ready,
    input  logic          tp_load
);

  localparam int unsigned POINTER_WIDTH = $clog2(BRIDGE_DEPTH) + 1;

  typedef logic [POINTER_WIDTH-1:0] pointer_t;

  function automatic logic queue_full(input pointer_t write, input pointer_t read);
    return (write[POINTER_WIDTH-2:0] == read[POINTER_WIDTH-2:0]) &&
        (write[POINTER_WIDTH-1] != read[POINTER_WIDTH-1]);
  endfunction

  // Requests, written by domain A
  bus_request_t [BRIDGE_DEPTH-1:0] request_q;
  pointer_t                        request_write_q;
  pointer_t                        request_read_q;
  logic                            request_push;

  assign a_request_ready = !queue_full(request_write_q, request_read_q);
  assign request_push    = a_request_valid && a_request_ready;

  logic [BRIDGE_DEPTH-1:0] request_load;

  for (genvar slot = 0; slot < BRIDGE_DEPTH; slot++) begin : g_request
    assign request_load[slot] =
        (request_push && request_write_q[POINTER_WIDTH-2:0] == (POINTER_WIDTH - 1)'(slot)) || tp_load;

    always_ff @(posedge clk_a or negedge rst_a_n) begin
      if (!rst_a_n) begin
        request_q[slot] <= '0;
      end else if (request_load[slot]) begin
        request_q[slot] <= a_request;
      end
    end
  end

  always_ff @(posedge clk_a or negedge rst_a_n) begin
    if (!rst_a_n) begin
      request_write_q <= '0;
    end else if (request_push) begin
      request_write_q <= request_write_q + 1'b1;
    end
  end

  always_ff @(posedge clk_b or negedge rst_b_n) begin
    if (!rst_b_n) begin
      request_read_q <= '0;
    end else if (b_request_pop && b_request_valid) begin
      request_read_q <= request_read_q + 1'b1;
    end
  end

  assign b_request_valid = (request_write_q != request_read_q);
  assign b_request       = request_q[request_read_q[POINTER_WIDTH-2:0]];

  // Responses, written by domain B
  bus_response_t [BRIDGE_DEPTH-1:0] response_q;
  pointer_t                         response_write_q;
  pointer_t                         response_read_q;
  logic                             response_push;

  assign b_response_ready = !queue_full(response_write_q, response_read_q);
  assign response_push    = b_response_push && b_response_ready;

  logic [BRIDGE_DEPTH-1:0] response_load;

  for (genvar slot = 0; slot < BRIDGE_DEPTH; slot++) begin : g_response
    assign response_load[slot] =
        (response_push && response_write_q[POINTER_WIDTH-2:0] == (POINTER_WIDTH - 1)'(slot)) || tp_load;

    always_ff @(posedge clk_b or negedge rst_b_n) begin
      if (!rst_b_n) begin
        response_q[slot] <= '0;
      end else if (response_load[slot]) begin
        response_q[slot] <= b_response;
      end
    end
  end

  always_ff @(posedge clk_b or negedge rst_b_n) begin
    if (!rst_b_n) begin
      response_write_q <= '0;
    end else if (response_push) begin
      response_write_q <= response_write_q + 1'b1;
    end
  end

  always_ff @(posedge clk_a or negedge rst_a_n) begin
    if (!rst_a_n) begin
      response_read_q <= '0;
    end else if (a_response_pop && a_response_valid) begin
      response_read_q <= response_read_q + 1'b1;
    end
  end

  assign a_response_valid = (response_write_q != response_read_q);
  assign a_response       = response_q[response_read_q[POINTER_WIDTH-2:0]];

endmodule
