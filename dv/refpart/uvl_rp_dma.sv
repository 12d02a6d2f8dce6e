// Word copy engine on the domain B bus
module uvl_rp_dma
  import uvl_rp_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                write_source,
    input  logic                write_destination,
    input  logic                write_length,
    input  logic                write_control,
    input  word_t               write_data,
    output word_t               source,
    output word_t               destination,
    output word_t               length,
    output logic          [3:0] status,
    output logic                request_valid,
    output bus_request_t        request,
    input  logic                request_accept,
    input  logic                response_valid,
    input  bus_response_t       response,
    output logic                done_event
);

  typedef enum logic [4:0] {
    DMA_IDLE       = 5'b00001,
    DMA_READ       = 5'b00010,
    DMA_READ_WAIT  = 5'b00100,
    DMA_WRITE      = 5'b01000,
    DMA_WRITE_WAIT = 5'b10000
  } dma_state_e;

  dma_state_e            state_q;
  logic       [XLEN-1:2] source_q;
  logic       [XLEN-1:2] destination_q;
  logic       [    15:0] length_q;
  word_t                 data_q;
  logic                  done_q;
  logic                  error_q;
  logic                  start;

  assign start = write_control && write_data[0] && (state_q == DMA_IDLE) && (length_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DMA_IDLE;
    end else begin
      unique case (state_q)
        DMA_IDLE:      if (start) state_q <= DMA_READ;
        DMA_READ:      if (request_accept) state_q <= DMA_READ_WAIT;
        DMA_READ_WAIT: if (response_valid) state_q <= response.error ? DMA_IDLE : DMA_WRITE;
        DMA_WRITE:     if (request_accept) state_q <= DMA_WRITE_WAIT;
        DMA_WRITE_WAIT: begin
          if (response_valid)
            state_q <= (response.error || length_q == 16'd1) ? DMA_IDLE : DMA_READ;
        end
        default:       state_q <= DMA_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_q      <= '0;
      destination_q <= '0;
      length_q      <= '0;
    end else if (state_q == DMA_IDLE) begin
      if (write_source) source_q <= write_data[XLEN-1:2];
      if (write_destination) destination_q <= write_data[XLEN-1:2];
      if (write_length) length_q <= write_data[15:0];
    end else if (state_q == DMA_WRITE_WAIT && response_valid && !response.error) begin
      source_q      <= source_q + 1'b1;
      destination_q <= destination_q + 1'b1;
      length_q      <= length_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_q <= '0;
    end else if (state_q == DMA_READ_WAIT && response_valid) begin
      data_q <= response.data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q  <= 1'b0;
      error_q <= 1'b0;
    end else if (start) begin
      done_q  <= 1'b0;
      error_q <= 1'b0;
    end else if ((state_q == DMA_READ_WAIT || state_q == DMA_WRITE_WAIT) && response_valid) begin
      if (response.error) begin
        done_q  <= 1'b1;
        error_q <= 1'b1;
      end else if (state_q == DMA_WRITE_WAIT && length_q == 16'd1) begin
        done_q <= 1'b1;
      end
    end
  end

  assign request_valid = (state_q == DMA_READ) || (state_q == DMA_WRITE);
  assign request = '{
          addr: (state_q == DMA_WRITE) ? destination_q : source_q,
          data: data_q,
          strobe: 4'b1111,
          write: (state_q == DMA_WRITE),
          tag: 2'd2
      };

  assign source = {source_q, 2'b00};
  assign destination = {destination_q, 2'b00};
  assign length = word_t'(length_q);
  assign status = {error_q, done_q, (state_q != DMA_IDLE), 1'b0};
  assign done_event = done_q;

endmodule
