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
    input  bus_response_t                 dma_response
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

  // Scratch words with byte strobes
  word_t [SCRATCH_COUNT-1:0] scratch_q;

  for (genvar index = 0; index < SCRATCH_COUNT; index++) begin : g_scratch
    for (genvar lane = 0; lane < 4; lane++) begin : g_lane
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          scratch_q[index][8*lane+:8] <= '0;
        end else if (write && access_strobe[lane] && access_addr == 7'(index)) begin
          scratch_q[index][8*lane+:8] <= access_data[8*lane+:8];
        end
      end
    end
  end

  // Timers
  word_t [1:0]       timer_count;
  word_t [1:0]       timer_compare;
  logic  [1:0][15:0] timer_control;
  logic  [1:0]       timer_event;

  for (genvar timer = 0; timer < 2; timer++) begin : g_timer
    logic [8:2] base;

    assign base = timer ? REG_TIMER1 : REG_TIMER0;

    uvl_rp_timer u_timer (
        .clk          (clk),
        .rst_n        (rst_n),
        .write_count  (write && access_addr == base),
        .write_compare(write && access_addr == base + 7'd1),
        .write_control(write && access_addr == base + 7'd2),
        .write_data   (access_data),
        .count        (timer_count[timer]),
        .compare      (timer_compare[timer]),
        .control      (timer_control[timer]),
        .timer_event  (timer_event[timer])
    );
  end

  // CRC
  word_t crc_value;

  uvl_rp_crc u_crc (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_data  (write && access_addr == REG_CRC_DATA),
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

  uvl_rp_dma u_dma (
      .clk              (clk),
      .rst_n            (rst_n),
      .write_source     (write && access_addr == REG_DMA_SOURCE),
      .write_destination(write && access_addr == REG_DMA_DESTINATION),
      .write_length     (write && access_addr == REG_DMA_LENGTH),
      .write_control    (write && access_addr == REG_DMA_CONTROL),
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

  uvl_rp_irq u_irq (
      .clk           (clk),
      .rst_n         (rst_n),
      .irq_async     (irq_async),
      .internal_event({dma_status[3], dma_done, timer_event}),
      .write_clear   (write && access_addr == REG_IRQ_PENDING),
      .write_mask    (write && access_addr == REG_IRQ_MASK),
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

  for (genvar entry = 0; entry < TRACE_DEPTH; entry++) begin : g_trace
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        trace_q[entry] <= '0;
      end else if (trace_push && trace_enable_q && trace_pointer_q == TRACE_INDEX_WIDTH'(entry)) begin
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
