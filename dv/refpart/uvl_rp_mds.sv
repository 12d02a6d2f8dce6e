// Combined radix-2 multiply, divide and square-root unit
//
// One result digit in {-1, 0, 1} is chosen per cycle from a two-fraction-bit
// estimate of the carry-save residual, and the digits are converted on the fly
// into the result and the result minus one unit in the last place. Operands are
// fractions: a product needs X below 1/2 and Y normalized to [1/2, 1), a
// quotient X below 1/2 and Y in [1/2, 1), and a square root X in [1/4, 1).
module uvl_rp_mds
  import uvl_rp_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       issue_valid,
    input  mds_op_e    issue_op,
    input  word_t      issue_x,
    input  word_t      issue_y,
    input  reg_index_t issue_rd,
    output logic       mds_idle,
    output logic       result_valid,
    output word_t      result_data,
    output reg_index_t result_rd,
    input  logic       result_ready
);

  localparam int unsigned FRACTION = MDS_FRACTION;
  localparam int unsigned RESIDUAL_FRACTION = FRACTION + 1;
  localparam int unsigned RESIDUAL_WIDTH = RESIDUAL_FRACTION + 3;
  localparam int unsigned DIGIT_WIDTH = RESIDUAL_FRACTION + 2;
  localparam int unsigned COUNT_WIDTH = $clog2(FRACTION + 1);

  // Residual estimate in quarters, and the integer part of a product digit
  localparam logic [4:0] ESTIMATE_MINUS_QUARTER = 5'b11111;
  localparam logic [4:0] ESTIMATE_MINUS_THREE_QUARTERS = 5'b11101;
  localparam logic [2:0] INTEGER_PLUS_ONE = 3'b001;
  localparam logic [2:0] INTEGER_MINUS_ONE = 3'b111;

  typedef logic [RESIDUAL_WIDTH-1:0] residual_t;
  typedef logic [DIGIT_WIDTH-1:0] digits_t;

  typedef enum logic [3:0] {
    STATE_IDLE   = 4'b0001,
    STATE_RUN    = 4'b0010,
    STATE_FINISH = 4'b0100,
    STATE_DONE   = 4'b1000
  } state_e;

  // Digit in {-1, 0, 1}
  typedef struct packed {
    logic nonzero;
    logic negative;
  } digit_t;

  state_e                             state_q;
  mds_op_e                            op_q;
  reg_index_t                         rd_q;
  logic       [      COUNT_WIDTH-1:0] count_q;
  logic       [         FRACTION-1:0] x_q;
  logic       [         FRACTION-1:0] y_q;
  residual_t                          sum_q;
  residual_t                          carry_q;
  digits_t                            quotient_q;
  digits_t                            quotient_minus_q;
  logic       [RESIDUAL_FRACTION-1:0] position_q;
  word_t                              result_q;

  // Residual estimate, two fraction bits
  logic       [                  4:0] estimate;
  digit_t                             digit;

  assign estimate = sum_q[RESIDUAL_WIDTH-1-:5] + carry_q[RESIDUAL_WIDTH-1-:5];

  // A product digit is 1 at or above 0, 0 at -1/4 and -1/2, and -1 below.
  // Quotient and root digits take the sign of the estimate plus 1/4.
  always_comb begin
    digit = '{nonzero: 1'b0, negative: 1'b0};
    if (op_q == MDS_MUL) begin
      if (!estimate[4]) begin
        digit = '{nonzero: 1'b1, negative: 1'b0};
      end else if (estimate <= ESTIMATE_MINUS_THREE_QUARTERS) begin
        digit = '{nonzero: 1'b1, negative: 1'b1};
      end
    end else if (op_q == MDS_SQRT && count_q == '0) begin
      digit = '{nonzero: 1'b1, negative: 1'b0};
    end else begin
      if (!estimate[4]) begin
        digit = '{nonzero: 1'b1, negative: 1'b0};
      end else if (estimate != ESTIMATE_MINUS_QUARTER) begin
        digit = '{nonzero: 1'b1, negative: 1'b1};
      end
    end
  end

  // Addend of the iteration
  logic      [RESIDUAL_FRACTION-1:0] position_next;
  logic      [RESIDUAL_FRACTION-1:0] root_fraction;
  logic      [RESIDUAL_FRACTION-1:0] root_minus_fraction;
  residual_t                         addend;
  logic                              addend_carry;

  assign position_next       = position_q >> 1;
  assign root_fraction       = quotient_q[RESIDUAL_FRACTION-1:0];
  assign root_minus_fraction = quotient_minus_q[RESIDUAL_FRACTION-1:0];

  always_comb begin
    addend       = '0;
    addend_carry = 1'b0;
    unique case (op_q)
      MDS_MUL: begin
        if (y_q[FRACTION-1]) begin
          addend[RESIDUAL_FRACTION-1:0] = {1'b0, x_q};
        end
        if (digit.nonzero) begin
          addend[RESIDUAL_WIDTH-1:RESIDUAL_FRACTION] = digit.negative ? INTEGER_PLUS_ONE : INTEGER_MINUS_ONE;
        end
      end
      MDS_DIV: begin
        if (digit.nonzero) begin
          addend = {3'b000, y_q, 1'b0};
          if (!digit.negative) begin
            addend       = ~addend;
            addend_carry = 1'b1;
          end
        end
      end
      default: begin
        if (digit.nonzero && !digit.negative) begin
          addend       = ~{3'b000, root_fraction | position_next};
          addend_carry = 1'b1;
        end else if (digit.nonzero) begin
          addend = {3'b000, root_minus_fraction | position_q | position_next};
        end
      end
    endcase
  end

  // Carry-save step on twice the residual
  residual_t sum_shifted;
  residual_t carry_shifted;
  residual_t sum_next;
  residual_t carry_next;

  assign sum_shifted = sum_q << 1;
  assign carry_shifted = carry_q << 1;
  assign sum_next = sum_shifted ^ carry_shifted ^ addend;
  assign carry_next = {
    (sum_shifted[RESIDUAL_WIDTH-2:0] & carry_shifted[RESIDUAL_WIDTH-2:0])
        | (sum_shifted[RESIDUAL_WIDTH-2:0] & addend[RESIDUAL_WIDTH-2:0])
        | (carry_shifted[RESIDUAL_WIDTH-2:0] & addend[RESIDUAL_WIDTH-2:0]),
    addend_carry
  };

  // On-the-fly conversion
  logic    [DIGIT_WIDTH-1:0] position_digit;
  digits_t                   quotient_next;
  digits_t                   quotient_minus_next;

  assign position_digit = {2'b00, position_q};

  always_comb begin
    if (!digit.nonzero) begin
      quotient_next       = quotient_q;
      quotient_minus_next = quotient_minus_q | position_digit;
    end else if (!digit.negative) begin
      quotient_next       = quotient_q | position_digit;
      quotient_minus_next = quotient_q;
    end else begin
      quotient_next       = quotient_minus_q | position_digit;
      quotient_minus_next = quotient_minus_q;
    end
  end

  // Final remainder sign selects the result or the result minus one
  residual_t remainder;
  logic      remainder_negative;
  digits_t   final_digits;

  assign remainder          = sum_q + carry_q;
  assign remainder_negative = remainder[RESIDUAL_WIDTH-1] && (op_q != MDS_MUL);
  assign final_digits       = remainder_negative ? quotient_minus_q : quotient_q;

  // Operation state
  logic start;
  logic last_iteration;

  assign start          = issue_valid && (state_q == STATE_IDLE);
  assign last_iteration = (count_q == COUNT_WIDTH'(FRACTION - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STATE_IDLE;
    end else begin
      unique case (state_q)
        STATE_IDLE:   if (issue_valid) state_q <= STATE_RUN;
        STATE_RUN:    if (last_iteration) state_q <= STATE_FINISH;
        STATE_FINISH: state_q <= STATE_DONE;
        STATE_DONE:   if (result_ready) state_q <= STATE_IDLE;
        default:      state_q <= STATE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q <= MDS_MUL;
      rd_q <= '0;
      x_q  <= '0;
    end else if (start) begin
      op_q <= issue_op;
      rd_q <= issue_rd;
      x_q  <= issue_x[FRACTION-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_q <= '0;
    end else if (start) begin
      y_q <= (issue_op == MDS_MUL) ? {issue_y[FRACTION-2:0], 1'b0} : issue_y[FRACTION-1:0];
    end else if (state_q == STATE_RUN && op_q == MDS_MUL) begin
      y_q <= y_q << 1;
    end
  end

  // Initial residual: X/2 for a product with y1 set and for a root, X for a quotient
  residual_t residual_initial;

  always_comb begin
    residual_initial = '0;
    unique case (issue_op)
      MDS_MUL: if (issue_y[FRACTION-1]) residual_initial = {3'b000, 1'b0, issue_x[FRACTION-1:0]};
      MDS_DIV: residual_initial = {3'b000, issue_x[FRACTION-1:0], 1'b0};
      default: residual_initial = {3'b000, 1'b0, issue_x[FRACTION-1:0]};
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q            <= '0;
      carry_q          <= '0;
      quotient_q       <= '0;
      quotient_minus_q <= '0;
      position_q       <= '0;
      count_q          <= '0;
    end else if (start) begin
      sum_q            <= residual_initial;
      carry_q          <= '0;
      quotient_q       <= '0;
      quotient_minus_q <= {2'b11, {RESIDUAL_FRACTION{1'b0}}};
      position_q       <= {1'b1, {(RESIDUAL_FRACTION - 1) {1'b0}}};
      count_q          <= '0;
    end else if (state_q == STATE_RUN) begin
      sum_q            <= sum_next;
      carry_q          <= carry_next;
      quotient_q       <= quotient_next;
      quotient_minus_q <= quotient_minus_next;
      position_q       <= position_next;
      count_q          <= count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= '0;
    end else if (state_q == STATE_FINISH) begin
      result_q <= final_digits[RESIDUAL_FRACTION-1-:XLEN];
    end
  end

  assign mds_idle     = (state_q == STATE_IDLE);
  assign result_valid = (state_q == STATE_DONE);
  assign result_data  = result_q;
  assign result_rd    = rd_q;

endmodule
