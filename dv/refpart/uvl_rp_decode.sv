// Instruction decoder
module uvl_rp_decode
  import uvl_rp_pkg::*;
(
    input  word_t                 instruction,
    input  logic       [XLEN-1:2] pc,
    input  logic                  predicted_taken,
    input  logic       [XLEN-1:2] predicted_target,
    output decoded_t              decoded,
    output reg_index_t            source_a,
    output reg_index_t            source_b,
    output logic                  reads_a,
    output logic                  reads_b
);

  opcode_e           opcode;
  reg_index_t        field_rd;
  reg_index_t        field_rs1;
  reg_index_t        field_rs2;
  logic       [15:0] immediate;
  word_t             immediate_signed;
  word_t             immediate_unsigned;

  assign opcode             = opcode_e'(instruction[31:26]);
  assign field_rd           = instruction[25:21];
  assign field_rs1          = instruction[20:16];
  assign field_rs2          = instruction[15:11];
  assign immediate          = instruction[15:0];
  assign immediate_signed   = {{16{immediate[15]}}, immediate};
  assign immediate_unsigned = {16'h0000, immediate};

  always_comb begin
    decoded                  = '0;
    decoded.valid            = 1'b1;
    decoded.pc               = pc;
    decoded.predicted_taken  = predicted_taken;
    decoded.predicted_target = predicted_target;
    decoded.rd               = field_rd;
    decoded.imm              = immediate_signed;
    source_a                 = field_rs1;
    source_b                 = field_rs2;
    reads_a                  = 1'b0;
    reads_b                  = 1'b0;

    unique case (opcode)
      OPC_OP: begin
        decoded.alu_op    = alu_op_e'(instruction[3:0]);
        decoded.writes_rd = 1'b1;
        decoded.illegal   = (instruction[3:0] > 4'(ALU_CLZ)) || (instruction[10:4] != '0);
        reads_a           = 1'b1;
        reads_b           = 1'b1;
      end
      OPC_ADDI, OPC_SLTI: begin
        decoded.alu_op    = (opcode == OPC_ADDI) ? ALU_ADD : ALU_SLT;
        decoded.use_imm   = 1'b1;
        decoded.writes_rd = 1'b1;
        reads_a           = 1'b1;
      end
      OPC_ANDI, OPC_ORI, OPC_XORI: begin
        decoded.alu_op    = (opcode == OPC_ANDI) ? ALU_AND : (opcode == OPC_ORI) ? ALU_OR : ALU_XOR;
        decoded.imm       = immediate_unsigned;
        decoded.use_imm   = 1'b1;
        decoded.writes_rd = 1'b1;
        reads_a           = 1'b1;
      end
      OPC_SLLI, OPC_SRLI, OPC_SRAI: begin
        decoded.alu_op = (opcode == OPC_SLLI) ? ALU_SLL : (opcode == OPC_SRLI) ? ALU_SRL : ALU_SRA;
        decoded.imm = immediate_unsigned;
        decoded.use_imm = 1'b1;
        decoded.writes_rd = 1'b1;
        decoded.illegal = (immediate[15:5] != '0);
        reads_a = 1'b1;
      end
      OPC_LW, OPC_LBU: begin
        decoded.alu_op      = ALU_ADD;
        decoded.use_imm     = 1'b1;
        decoded.load        = 1'b1;
        decoded.byte_access = (opcode == OPC_LBU);
        decoded.writes_rd   = 1'b1;
        reads_a             = 1'b1;
      end
      OPC_SW, OPC_SB: begin
        decoded.alu_op      = ALU_ADD;
        decoded.use_imm     = 1'b1;
        decoded.store       = 1'b1;
        decoded.byte_access = (opcode == OPC_SB);
        source_b            = field_rd;
        reads_a             = 1'b1;
        reads_b             = 1'b1;
      end
      OPC_BEQ, OPC_BNE, OPC_BLT, OPC_BGE, OPC_BLTU, OPC_BGEU: begin
        decoded.alu_op = ALU_SUB;
        decoded.branch = branch_e'(3'(opcode[2:0]) + 3'd1);
        source_b       = field_rd;
        reads_a        = 1'b1;
        reads_b        = 1'b1;
      end
      OPC_JAL: begin
        decoded.branch    = BR_JUMP;
        decoded.link      = 1'b1;
        decoded.writes_rd = 1'b1;
        decoded.imm       = {{11{instruction[20]}}, instruction[20:0]};
      end
      OPC_JALR: begin
        decoded.branch        = BR_JUMP;
        decoded.link          = 1'b1;
        decoded.jump_register = 1'b1;
        decoded.writes_rd     = 1'b1;
        reads_a               = 1'b1;
      end
      OPC_LUI: begin
        decoded.alu_op    = ALU_PASS;
        decoded.imm       = {immediate, 16'h0000};
        decoded.use_imm   = 1'b1;
        decoded.writes_rd = 1'b1;
      end
      OPC_MDS: begin
        decoded.mds     = 1'b1;
        decoded.mds_op  = mds_op_e'(instruction[1:0]);
        decoded.illegal = (instruction[1:0] == 2'b11);
        reads_a         = 1'b1;
        reads_b         = 1'b1;
      end
      OPC_CSRR: begin
        decoded.csr_read  = 1'b1;
        decoded.imm       = immediate_unsigned;
        decoded.writes_rd = 1'b1;
      end
      OPC_CSRW: begin
        decoded.csr_write = 1'b1;
        decoded.imm       = immediate_unsigned;
        reads_a           = 1'b1;
      end
      OPC_ERET: begin
        decoded.eret = 1'b1;
      end
      default: begin
        decoded.illegal = 1'b1;
      end
    endcase

    if (field_rd == '0) decoded.writes_rd = 1'b0;
  end

endmodule
