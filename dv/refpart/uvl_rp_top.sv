// Reference partition: core in domain A, bus interface and peripherals in domain B
module uvl_rp_top
  import uvl_rp_pkg::*;
(
    input  logic                       clk_a,
    input  logic                       rst_a_n,
    input  logic                       clk_b,
    input  logic                       rst_b_n,
    output logic                       ifetch_req,
    output logic       [     XLEN-1:2] ifetch_addr,
    input  logic                       ifetch_valid,
    input  word_t                      ifetch_data,
    output logic                       bus_req_valid,
    output logic       [     XLEN-1:2] bus_req_addr,
    output word_t                      bus_req_wdata,
    output logic       [          3:0] bus_req_strobe,
    output logic                       bus_req_write,
    input  logic                       bus_req_ready,
    input  logic                       bus_rsp_valid,
    input  word_t                      bus_rsp_data,
    input  logic                       bus_rsp_error,
    input  logic       [IRQ_COUNT-1:0] irq_async,
    output logic                       trace_valid,
    output logic       [     XLEN-1:2] trace_pc,
    output word_t                      trace_data,
    input  tp_groups_t                 tp_en,
    input  logic                       tp_mode
);

  // A test point acts only while its group's enable and tp_mode are both high
  tp_groups_t tp_active;

  assign tp_active = tp_en & {TP_GROUPS{tp_mode}};

  // Load control points outside the core follow the core's cycle parity too
  tp_groups_t    tp_loaded;

  // Core, domain A
  logic          a_request_valid;
  bus_request_t  a_request;
  logic          a_request_ready;
  logic          a_response_valid;
  bus_response_t a_response;
  logic          a_response_pop;
  logic          irq_level;

  uvl_rp_core u_core (
      .clk           (clk_a),
      .rst_n         (rst_a_n),
      .ifetch_req    (ifetch_req),
      .ifetch_addr   (ifetch_addr),
      .ifetch_valid  (ifetch_valid),
      .ifetch_data   (ifetch_data),
      .request_valid (a_request_valid),
      .request       (a_request),
      .request_ready (a_request_ready),
      .response_valid(a_response_valid),
      .response      (a_response),
      .response_pop  (a_response_pop),
      .irq_level     (irq_level),
      .trace_valid   (trace_valid),
      .trace_pc      (trace_pc),
      .trace_data    (trace_data),
      .tp_active     (tp_active),
      .tp_loaded     (tp_loaded)
  );

  // Domain crossing
  logic          b_request_valid;
  bus_request_t  b_request;
  logic          b_request_pop;
  logic          b_response_push;
  bus_response_t b_response;
  logic          b_response_ready;

  uvl_rp_bridge u_bridge (
      .clk_a           (clk_a),
      .rst_a_n         (rst_a_n),
      .clk_b           (clk_b),
      .rst_b_n         (rst_b_n),
      .a_request_valid (a_request_valid),
      .a_request       (a_request),
      .a_request_ready (a_request_ready),
      .a_response_valid(a_response_valid),
      .a_response      (a_response),
      .a_response_pop  (a_response_pop),
      .b_request_valid (b_request_valid),
      .b_request       (b_request),
      .b_request_pop   (b_request_pop),
      .b_response_push (b_response_push),
      .b_response      (b_response),
      .b_response_ready(b_response_ready),
      .tp_load         (tp_loaded[TP_BRIDGE_LOAD])
  );

  // Bus interface and peripherals, domain B
  logic                dma_request_valid;
  bus_request_t        dma_request;
  logic                dma_request_accept;
  logic                dma_response_valid;
  bus_response_t       dma_response;
  logic                periph_valid;
  logic                periph_write;
  logic          [8:2] periph_addr;
  word_t               periph_data;
  logic          [3:0] periph_strobe;
  word_t               periph_read_data;
  logic                periph_error;
  logic                trace_push;
  word_t               trace_entry;

  uvl_rp_busif u_busif (
      .clk                  (clk_b),
      .rst_n                (rst_b_n),
      .bridge_request_valid (b_request_valid),
      .bridge_request       (b_request),
      .bridge_request_pop   (b_request_pop),
      .bridge_response_push (b_response_push),
      .bridge_response      (b_response),
      .bridge_response_ready(b_response_ready),
      .dma_request_valid    (dma_request_valid),
      .dma_request          (dma_request),
      .dma_request_accept   (dma_request_accept),
      .dma_response_valid   (dma_response_valid),
      .dma_response         (dma_response),
      .periph_valid         (periph_valid),
      .periph_write         (periph_write),
      .periph_addr          (periph_addr),
      .periph_data          (periph_data),
      .periph_strobe        (periph_strobe),
      .periph_read_data     (periph_read_data),
      .periph_error         (periph_error),
      .trace_push           (trace_push),
      .trace_entry          (trace_entry),
      .bus_req_valid        (bus_req_valid),
      .bus_req_addr         (bus_req_addr),
      .bus_req_wdata        (bus_req_wdata),
      .bus_req_strobe       (bus_req_strobe),
      .bus_req_write        (bus_req_write),
      .bus_req_ready        (bus_req_ready),
      .bus_rsp_valid        (bus_rsp_valid),
      .bus_rsp_data         (bus_rsp_data),
      .bus_rsp_error        (bus_rsp_error),
      .tp_local             (tp_active[TP_BUS_ACCESS]),
      .tp_handshake         (tp_active[TP_BUS_HANDSHAKE])
  );

  uvl_rp_periph u_periph (
      .clk               (clk_b),
      .rst_n             (rst_b_n),
      .access_valid      (periph_valid),
      .access_write      (periph_write),
      .access_addr       (periph_addr),
      .access_data       (periph_data),
      .access_strobe     (periph_strobe),
      .read_data         (periph_read_data),
      .access_error      (periph_error),
      .irq_async         (irq_async),
      .irq_level         (irq_level),
      .trace_push        (trace_push),
      .trace_entry       (trace_entry),
      .dma_request_valid (dma_request_valid),
      .dma_request       (dma_request),
      .dma_request_accept(dma_request_accept),
      .dma_response_valid(dma_response_valid),
      .dma_response      (dma_response),
      .tp_scratch_load   (tp_loaded[TP_SCRATCH_LOAD]),
      .tp_trace_load     (tp_loaded[TP_TRACE_LOAD]),
      .tp_register_load  (tp_loaded[TP_PERIPH_LOAD]),
      .tp_tick           (tp_active[TP_COUNTER])
  );

endmodule
