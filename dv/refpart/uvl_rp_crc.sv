// CRC-32 engine, one data word per write, least significant bit first
module uvl_rp_crc
  import uvl_rp_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        write_data,
    input  logic  [3:0] write_strobe,
    input  logic        write_value,
    input  word_t       data,
    output word_t       value
);

  localparam word_t POLYNOMIAL = 32'hEDB8_8320;

  word_t crc_q;
  word_t crc_next;

  // Byte lanes without a strobe are skipped
  always_comb begin
    crc_next = crc_q;
    for (int lane = 0; lane < 4; lane++) begin
      if (write_strobe[lane]) begin
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          if (crc_next[0] ^ data[8*lane+bit_index]) begin
            crc_next = (crc_next >> 1) ^ POLYNOMIAL;
          end else begin
            crc_next = crc_next >> 1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= '1;
    end else if (write_value) begin
      crc_q <= data;
    end else if (write_data) begin
      crc_q <= crc_next;
    end
  end

  assign value = ~crc_q;

endmodule
