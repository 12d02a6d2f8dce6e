// Integer ALU
module uvl_rp_alu
  import uvl_rp_pkg::*;
(
    input  alu_op_e operation,
    input  word_t   operand_a,
    input  word_t   operand_b,
    output word_t   result
);

  // Shared adder for add, subtract and the comparisons
  logic          subtract;
  logic [XLEN:0] sum;
  logic          less_signed;
  logic          less_unsigned;

  assign subtract = (operation != ALU_ADD);
  assign sum = {1'b0, operand_a} + {1'b0, subtract ? ~operand_b : operand_b} + (XLEN + 1)'(subtract);
  assign less_unsigned = !sum[XLEN];
  assign less_signed = (operand_a[XLEN-1] != operand_b[XLEN-1]) ? operand_a[XLEN-1] : sum[XLEN-1];

  // Shifter, right shifts on the reversed operand for left shifts
  logic  [   4:0] amount;
  word_t          shift_input;
  logic  [XLEN:0] shift_extended;
  word_t          shift_right;
  word_t          shift_left;

  assign amount = operand_b[4:0];
  function automatic word_t reverse(input word_t value);
    for (int bit_index = 0; bit_index < XLEN; bit_index++) begin
      reverse[bit_index] = value[XLEN-1-bit_index];
    end
  endfunction

  assign shift_input    = (operation == ALU_SLL) ? reverse(operand_a) : operand_a;
  assign shift_extended = {(operation == ALU_SRA) && operand_a[XLEN-1], shift_input};
  assign shift_right    = word_t'($signed(shift_extended) >>> amount);
  assign shift_left     = reverse(shift_right);

  // Leading zeros
  logic [5:0] leading_zeros;

  always_comb begin
    leading_zeros = 6'd32;
    for (int bit_index = 0; bit_index < XLEN; bit_index++) begin
      if (operand_a[bit_index]) leading_zeros = 6'(XLEN - 1 - bit_index);
    end
  end

  always_comb begin
    unique case (operation)
      ALU_ADD, ALU_SUB: result = sum[XLEN-1:0];
      ALU_AND:          result = operand_a & operand_b;
      ALU_OR:           result = operand_a | operand_b;
      ALU_XOR:          result = operand_a ^ operand_b;
      ALU_SLL:          result = shift_left;
      ALU_SRL, ALU_SRA: result = shift_right;
      ALU_SLT:          result = word_t'(less_signed);
      ALU_SLTU:         result = word_t'(less_unsigned);
      ALU_CLZ:          result = word_t'(leading_zeros);
      default:          result = operand_b;
    endcase
  end

endmodule
