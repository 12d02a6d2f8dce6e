// Interrupt controller: synchronized external lines and internal events
module uvl_rp_irq
  import uvl_rp_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [IRQ_COUNT-1:0] irq_async,
    input  logic [          3:0] internal_event,
    input  logic                 write_clear,
    input  logic                 write_mask,
    input  logic [          7:0] write_data,
    output logic [          7:0] pending,
    output logic [          7:0] mask,
    output logic                 irq_level
);

  logic [IRQ_COUNT-1:0] irq_sync;
  logic [IRQ_COUNT-1:0] irq_previous_q;
  logic [          7:0] source;
  logic [          7:0] source_previous;
  logic [          3:0] internal_previous_q;
  logic [          7:0] pending_q;
  logic [          7:0] mask_q;
  logic [          7:0] rising;

  uvl_sync #(
      .WIDTH (IRQ_COUNT),
      .STAGES(2)
  ) u_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(irq_async),
      .sync_out(irq_sync)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_previous_q      <= '0;
      internal_previous_q <= '0;
    end else begin
      irq_previous_q      <= irq_sync;
      internal_previous_q <= internal_event;
    end
  end

  assign source          = {internal_event, irq_sync};
  assign source_previous = {internal_previous_q, irq_previous_q};
  assign rising          = source & ~source_previous;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= (pending_q & ~(write_clear ? write_data : 8'h00)) | rising;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '0;
    end else if (write_mask) begin
      mask_q <= write_data;
    end
  end

  assign pending   = pending_q;
  assign mask      = mask_q;
  assign irq_level = ((pending_q & mask_q) != '0);

endmodule
