// Flop-based FIFO storage
//
// A pop removes the head only when the FIFO holds an entry, and a push is
// taken when there is room or when a pop frees an entry in the same cycle.
// The user decides whether a refused push is dropped. A clear empties the
// FIFO and wins over a push or pop in the same cycle.
module uvl_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    input logic             fifo_push,
    input logic [WIDTH-1:0] fifo_push_data,
    input logic             fifo_pop,
    input logic             fifo_clear,

    output logic                       fifo_head_valid,
    output logic [          WIDTH-1:0] fifo_head_data,
    output logic [$clog2(DEPTH+1)-1:0] fifo_count,
    output logic                       fifo_full
);

  localparam int unsigned POINTER_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  if (DEPTH != (1 << POINTER_W)) begin : g_depth_check
    $error("uvl_fifo needs a power-of-two depth");
  end

  logic [    WIDTH-1:0] fifo_entry_q     [DEPTH];
  logic [POINTER_W-1:0] fifo_read_ptr_q;
  logic [POINTER_W-1:0] fifo_write_ptr_q;
  logic [  COUNT_W-1:0] fifo_count_q;
  logic                 fifo_pop_taken;
  logic                 fifo_push_taken;

  assign fifo_pop_taken  = fifo_pop && (fifo_count_q != '0);
  assign fifo_push_taken = fifo_push && ((fifo_count_q != COUNT_W'(DEPTH)) || fifo_pop_taken);

  // Storage
  always_ff @(posedge clk) begin
    if (fifo_push_taken && !fifo_clear) begin
      fifo_entry_q[fifo_write_ptr_q] <= fifo_push_data;
    end
  end

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_read_ptr_q  <= '0;
      fifo_write_ptr_q <= '0;
      fifo_count_q     <= '0;
    end else if (fifo_clear) begin
      fifo_read_ptr_q  <= '0;
      fifo_write_ptr_q <= '0;
      fifo_count_q     <= '0;
    end else begin
      if (fifo_pop_taken) begin
        fifo_read_ptr_q <= fifo_read_ptr_q + 1'b1;
      end
      if (fifo_push_taken) begin
        fifo_write_ptr_q <= fifo_write_ptr_q + 1'b1;
      end
      if (fifo_push_taken && !fifo_pop_taken) begin
        fifo_count_q <= fifo_count_q + 1'b1;
      end else if (fifo_pop_taken && !fifo_push_taken) begin
        fifo_count_q <= fifo_count_q - 1'b1;
      end
    end
  end

  assign fifo_head_valid = fifo_count_q != '0;
  assign fifo_head_data  = fifo_entry_q[fifo_read_ptr_q];
  assign fifo_count      = fifo_count_q;
  assign fifo_full       = fifo_count_q == COUNT_W'(DEPTH);

endmodule
