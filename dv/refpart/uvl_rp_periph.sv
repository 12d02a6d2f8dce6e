// Domain B peripheral registers: scratch words, timers, CRC, interrupts, DMA and the bus trace
module uvl_rp_periph
  import uvl_rp_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          access_valid,
    input  logic                          access_write,
    input  logic          [          8:2] access_addr,
    input  word_t                         access_data,
    input  logic          [          3:0] access_strobe,
    output word_t                         read_data,
    output logic                          access_error,
    input  logic          [IRQ_COUNT-1:0] irq_async,
    output logic                          irq_level,
    input  logic                          trace_push,
    input  word_t                         trace_entry,
    output logic                          dma_request_valid,
    output bus_request_t                  dma_request,
    input  logic                          dma_request_accept,
    input  logic                          dma_response_valid,
    input  bus_response_t                 dma_response,
    input  logic                          tp_scratch_load,
    input  logic                          tp_trace_load,
    input  logic                          tp_register_load,
    input  logic                          tp_tick
);

  localparam int unsigned TRACE_INDEX_WIDTH = $clog2(TRACE_DEPTH);

  // Register offsets, in words
  localparam logic [8:2] REG_TIMER0 = 7'h10;
  localparam logic [8:2] REG_TIMER1 = 7'h14;
  localparam logic [8:2] REG_CRC_DATA = 7'h18;
  localparam logic [8:2] REG_CRC_VALUE = 7'h19;
  localparam logic [8:2] REG_IRQ_PENDING = 7'h1C;
  localparam logic [8:2] REG_IRQ_MASK = 7'h1D;
  localparam logic [8:2] REG_DMA_SOURCE = 7'h20;
  localparam logic [8:2] REG_DMA_DESTINATION = 7'h21;
  localparam logic [8:2] REG_DMA_LENGTH = 7'h22;
  localparam logic [8:2] REG_DMA_CONTROL = 7'h23;
  localparam logic [8:2] REG_TRACE_CONTROL = 7'h24;

  logic write;

  assign write = access_valid && access_write;

  // Scratch words with byte strobes, a control point on each word's write decode
  word_t [SCRATCH_COUNT-1:0] scratch_q;
  logic  [SCRATCH_COUNT-1:0] scratch_write;

  for (genvar index = 0; index < SCRATCH_COUNT; index++) begin : g_scratch
    assign scratch_write[index] = (write && access_addr == 7'(index)) || tp_scratch_load;

    for (genvar lane = 0; lane < 4; lane++) begin : g_lane
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          scratch_q[index][8*lane+:8] <= '0;
        end else if (scratch_write[index] && access_strobe[lane]) begin
          scratch_q[index][8*lane+:8] <= access_data[8*lane+:8];
        end
      end
    end
  end

  // Timers. Control points on the register write decodes here and below.
  word_t [1:0]       timer_count;
  word_t [1:0]       timer_compare;
  logic  [1:0][15:0] timer_control;
  logic  [1:0]       timer_event;
  logic  [1:0]       timer_write_count;
  logic  [1:0]       timer_write_compare;
  logic  [1:0]       timer_write_control;

  for (genvar timer = 0; timer < 2; timer++) begin : g_timer
    logic [8:2] base;

    assign base                       = timer ? REG_TIMER1 : REG_TIMER0;
    assign timer_write_count[timer]   = (write && access_addr == base) || tp_register_load;
    assign timer_write_compare[timer] = (write && access_addr == base + 7'd1) || tp_register_load;
    assign timer_write_control[timer] = (write && access_addr == base + 7'd2) || tp_register_load;

    uvl_rp_timer u_timer (
        .clk          (clk),
        .rst_n        (rst_n),
        .write_count  (timer_write_count[timer]),
        .write_compare(timer_write_compare[timer]),
        .write_control(timer_write_control[timer]),
        .write_data   (access_data),
        .count        (timer_count[timer]),
        .compare      (timer_compare[timer]),
        .control      (timer_control[timer]),
        .timer_event  (timer_event[timer]),
        .tp_tick      (tp_tick)
    );
  end

  // CRC
  word_t crc_value;
  logic  crc_write_data;

  assign crc_write_data = (write && access_addr == REG_CRC_DATA) || tp_register_load;

  uvl_rp_crc u_crc (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_data  (crc_write_data),
      .write_strobe(access_strobe),
      .write_value (write && access_addr == REG_CRC_VALUE),
      .data        (access_data),
      .value       (crc_value)
  );

  // DMA
  word_t       dma_source;
  word_t       dma_destination;
  word_t       dma_length;
  logic  [3:0] dma_status;
  logic        dma_done;
  logic  [3:0] dma_write;

  assign dma_write[0] = (write && access_addr == REG_DMA_SOURCE) || tp_register_load;
  assign dma_write[1] = (write && access_addr == REG_DMA_DESTINATION) || tp_register_load;
  assign dma_write[2] = (write && access_addr == REG_DMA_LENGTH) || tp_register_load;
  assign dma_write[3] = (write && access_addr == REG_DMA_CONTROL) || tp_register_load;

  uvl_rp_dma u_dma (
      .clk              (clk),
      .rst_n            (rst_n),
      .write_source     (dma_write[0]),
      .write_destination(dma_write[1]),
      .write_length     (dma_write[2]),
      .write_control    (dma_write[3]),
      .write_data       (access_data),
      .source           (dma_source),
      .destination      (dma_destination),
      .length           (dma_length),
      .status           (dma_status),
      .request_valid    (dma_request_valid),
      .request          (dma_request),
      .request_accept   (dma_request_accept),
      .response_valid   (dma_response_valid),
      .response         (dma_response),
      .done_event       (dma_done)
  );

  // Interrupts
  logic [7:0] irq_pending;
  logic [7:0] irq_mask;
  logic       irq_write_clear;
  logic       irq_write_mask;

  assign irq_write_clear = (write && access_addr == REG_IRQ_PENDING) || tp_register_load;
  assign irq_write_mask  = (write && access_addr == REG_IRQ_MASK) || tp_register_load;

  uvl_rp_irq u_irq (
      .clk           (clk),
      .rst_n         (rst_n),
      .irq_async     (irq_async),
      .internal_event({dma_status[3], dma_done, timer_event}),
      .write_clear   (irq_write_clear),
      .write_mask    (irq_write_mask),
      .write_data    (access_data[7:0]),
      .pending       (irq_pending),
      .mask          (irq_mask),
      .irq_level     (irq_level)
  );

  // Bus trace ring
  word_t [      TRACE_DEPTH-1:0] trace_q;
  logic  [TRACE_INDEX_WIDTH-1:0] trace_pointer_q;
  logic                          trace_enable_q;
  logic                          trace_wrapped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace_enable_q  <= 1'b0;
      trace_pointer_q <= '0;
      trace_wrapped_q <= 1'b0;
    end else if (write && access_addr == REG_TRACE_CONTROL) begin
      trace_enable_q  <= access_data[0];
      trace_pointer_q <= '0;
      trace_wrapped_q <= 1'b0;
    end else if (trace_push && trace_enable_q) begin
      trace_pointer_q <= trace_pointer_q + 1'b1;
      if (trace_pointer_q == '1) trace_wrapped_q <= 1'b1;
    end
  end

  logic [TRACE_DEPTH-1:0] trace_load;

  for (genvar entry = 0; entry < TRACE_DEPTH; entry++) begin : g_trace
    assign trace_load[entry] =
        (trace_push && trace_enable_q && trace_pointer_q == TRACE_INDEX_WIDTH'(entry)) || tp_trace_load;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        trace_q[entry] <= '0;
      end else if (trace_load[entry]) begin
        trace_q[entry] <= trace_entry;
      end
    end
  end

  // Read mux
  always_comb begin
    read_data    = '0;
    access_error = 1'b0;
    if (access_addr[8]) begin
      read_data    = trace_q[access_addr[TRACE_INDEX_WIDTH+1:2]];
      access_error = access_write || (access_addr[7:TRACE_INDEX_WIDTH+2] != '0);
    end else if (access_addr < 7'(SCRATCH_COUNT)) begin
      read_data = scratch_q[access_addr[$clog2(SCRATCH_COUNT)+1:2]];
    end else begin
      unique case (access_addr)
        REG_TIMER0: read_data = timer_count[0];
        REG_TIMER0 + 7'd1: read_data = timer_compare[0];
        REG_TIMER0 + 7'd2: read_data = word_t'(timer_control[0]);
        REG_TIMER1: read_data = timer_count[1];
        REG_TIMER1 + 7'd1: read_data = timer_compare[1];
        REG_TIMER1 + 7'd2: read_data = word_t'(timer_control[1]);
        REG_CRC_DATA: read_data = '0;
        REG_CRC_VALUE: read_data = crc_value;
        REG_IRQ_PENDING: read_data = word_t'(irq_pending);
        REG_IRQ_MASK: read_data = word_t'(irq_mask);
        REG_DMA_SOURCE: read_data = dma_source;
        REG_DMA_DESTINATION: read_data = dma_destination;
        REG_DMA_LENGTH: read_data = dma_length;
        REG_DMA_CONTROL: read_data = word_t'(dma_status);
        REG_TRACE_CONTROL:
        read_data = {24'h000000, trace_wrapped_q, trace_pointer_q, 1'b0, trace_enable_q};
        default: access_error = 1'b1;
      endcase
    end
  end

endmodule
