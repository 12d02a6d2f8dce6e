// Reference partition with its test points tied off, for the coverage reference
module uvl_rp_reference
  import uvl_rp_pkg::*;
(
    input  logic                  clk_a,
    input  logic                  rst_a_n,
    input  logic                  clk_b,
    input  logic                  rst_b_n,
    output logic                  ifetch_req,
    output logic  [     XLEN-1:2] ifetch_addr,
    input  logic                  ifetch_valid,
    input  word_t                 ifetch_data,
    output logic                  bus_req_valid,
    output logic  [     XLEN-1:2] bus_req_addr,
    output word_t                 bus_req_wdata,
    output logic  [          3:0] bus_req_strobe,
    output logic                  bus_req_write,
    input  logic                  bus_req_ready,
    input  logic                  bus_rsp_valid,
    input  word_t                 bus_rsp_data,
    input  logic                  bus_rsp_error,
    input  logic  [IRQ_COUNT-1:0] irq_async,
    output logic                  trace_valid,
    output logic  [     XLEN-1:2] trace_pc,
    output word_t                 trace_data
);

  uvl_rp_top u_partition (
      .clk_a         (clk_a),
      .rst_a_n       (rst_a_n),
      .clk_b         (clk_b),
      .rst_b_n       (rst_b_n),
      .ifetch_req    (ifetch_req),
      .ifetch_addr   (ifetch_addr),
      .ifetch_valid  (ifetch_valid),
      .ifetch_data   (ifetch_data),
      .bus_req_valid (bus_req_valid),
      .bus_req_addr  (bus_req_addr),
      .bus_req_wdata (bus_req_wdata),
      .bus_req_strobe(bus_req_strobe),
      .bus_req_write (bus_req_write),
      .bus_req_ready (bus_req_ready),
      .bus_rsp_valid (bus_rsp_valid),
      .bus_rsp_data  (bus_rsp_data),
      .bus_rsp_error (bus_rsp_error),
      .irq_async     (irq_async),
      .trace_valid   (trace_valid),
      .trace_pc      (trace_pc),
      .trace_data    (trace_data),
      .tp_en         ('0),
      .tp_mode       (1'b0)
  );

endmodule
