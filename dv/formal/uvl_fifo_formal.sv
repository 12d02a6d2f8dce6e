// Fail FIFO proof wrapper
module uvl_fifo_formal
  import uvl_pkg::*;
#(
    parameter int unsigned WIDTH = 3,
    parameter int unsigned DEPTH = 4
) (
    input logic                      clk,
    input logic                      rst_release,
    input logic                      fifo_push,
    input logic          [WIDTH-1:0] fifo_push_data,
    input logic                      fifo_pop,
    input logic                      fifo_clear,
    input cmd_t                      access_unit_cmd,
    input access_diag_t              access_diag_pop,
    input misr_guard_t               misr_guard_sig,
    input compact_diag_t             compact_diag_parity,
    input guard_diag_t               guard_diag_ctrl,
    input store_diag_t               store_diag_word
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    rst_n  <= rst_n || rst_release;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // Storage
  logic               fifo_head_valid;
  logic [  WIDTH-1:0] fifo_head_data;
  logic [COUNT_W-1:0] fifo_count;
  logic               fifo_full;
  logic               push_taken;
  logic               pop_taken;

  uvl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk            (clk),
      .rst_n          (rst_n),
      .fifo_push      (fifo_push),
      .fifo_push_data (fifo_push_data),
      .fifo_pop       (fifo_pop),
      .fifo_clear     (fifo_clear),
      .fifo_head_valid(fifo_head_valid),
      .fifo_head_data (fifo_head_data),
      .fifo_count     (fifo_count),
      .fifo_full      (fifo_full)
  );

  // Reference queue, entry 0 is the oldest
  logic [  DEPTH-1:0][WIDTH-1:0] queue_q;
  logic [COUNT_W-1:0]            queue_count_q;

  assign pop_taken  = fifo_pop && queue_count_q != '0;
  assign push_taken = fifo_push && (queue_count_q != COUNT_W'(DEPTH) || pop_taken);

  always_ff @(posedge clk) begin
    logic [  DEPTH-1:0][WIDTH-1:0] queue;
    logic [COUNT_W-1:0]            count;
    queue = queue_q;
    count = queue_count_q;
    if (pop_taken) begin
      queue = queue >> WIDTH;
      count = count - 1'b1;
    end
    if (push_taken) begin
      queue[count] = fifo_push_data;
      count        = count + 1'b1;
    end
    if (!rst_n || fifo_clear) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= count;
    end
    queue_q <= queue;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (fifo_count == queue_count_q);
      assert (fifo_head_valid == (queue_count_q != '0));
      assert (fifo_full == (queue_count_q == COUNT_W'(DEPTH)));
      assert (!fifo_head_valid || fifo_head_data == queue_q[0]);
    end
  end

  // Drop count of the fail FIFO. The pushes come from a cut point on the
  // compare result flops, so any push sequence is allowed.
  diag_access_t diag_access_status;

  uvl_diag u_diag (
      .clk                (clk),
      .rst_n              (rst_n),
      .access_unit_cmd    (access_unit_cmd),
      .misr_guard_sig     (misr_guard_sig),
      .compact_diag_parity(compact_diag_parity),
      .access_diag_pop    (access_diag_pop),
      .guard_diag_ctrl    (guard_diag_ctrl),
      .store_diag_word    (store_diag_word),
      .diag_access_status (diag_access_status)
  );

  logic                    diag_push;
  logic                    diag_pop;
  logic [FAIL_COUNT_W-1:0] held_q;
  logic [ FAIL_DROP_W-1:0] dropped_q;
  logic                    refused;

  assign diag_push = u_diag.diag_result_valid_q1 && u_diag.diag_result_fail_q1;
  assign diag_pop  = access_diag_pop.pop && held_q != '0;
  assign refused   = diag_push && held_q == FAIL_COUNT_W'(FAIL_FIFO_DEPTH) && !diag_pop;

  always_ff @(posedge clk) begin
    if (!rst_n || access_unit_cmd.log_clear) begin
      held_q    <= '0;
      dropped_q <= '0;
    end else begin
      held_q <= held_q + FAIL_COUNT_W'(diag_push && !refused) - FAIL_COUNT_W'(diag_pop);
      if (refused && dropped_q != '1) begin
        dropped_q <= dropped_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (diag_access_status.count == held_q);
      assert (diag_access_status.head_valid == (held_q != '0));
      assert (diag_access_status.dropped == dropped_q);
    end
  end

endmodule
