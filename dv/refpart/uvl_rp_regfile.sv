// Integer register file, two read ports and one write port, register 0 reads as zero
module uvl_rp_regfile
  import uvl_rp_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  reg_index_t read_a_index,
    output word_t      read_a_data,
    input  reg_index_t read_b_index,
    output word_t      read_b_data,
    input  logic       write_enable,
    input  reg_index_t write_index,
    input  word_t      write_data,
    input  logic       tp_load
);

  word_t [REG_COUNT-1:1] register_q;
  logic  [REG_COUNT-1:1] register_load;

  // Control points load every register, so launch-on-capture launches from them
  for (genvar index = 1; index < REG_COUNT; index++) begin : g_register
    assign register_load[index] = (write_enable && write_index == reg_index_t'(index)) || tp_load;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        register_q[index] <= '0;
      end else if (register_load[index]) begin
        register_q[index] <= write_data;
      end
    end
  end

  // Read ports
  always_comb begin
    read_a_data = '0;
    read_b_data = '0;
    for (int index = 1; index < REG_COUNT; index++) begin
      if (read_a_index == reg_index_t'(index)) read_a_data = register_q[index];
      if (read_b_index == reg_index_t'(index)) read_b_data = register_q[index];
    end
  end

endmodule
