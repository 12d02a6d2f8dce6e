// Reference partition types and sizes
package uvl_rp_pkg;

  localparam int unsigned XLEN = 32;
  localparam int unsigned REG_INDEX_WIDTH = 5;
  localparam int unsigned REG_COUNT = 32;
  localparam int unsigned CSR_ADDR_WIDTH = 12;

  // Combined multiply, divide and square-root unit
  localparam int unsigned MDS_FRACTION = 32;
  localparam int unsigned MDS_UNITS = 2;

  // Fetch queue, branch target buffer, store buffer, protection regions
  localparam int unsigned FETCH_DEPTH = 4;
  localparam int unsigned BTB_ENTRIES = 32;
  localparam int unsigned BTB_TAG_WIDTH = 10;
  localparam int unsigned STORE_DEPTH = 4;
  localparam int unsigned MPU_REGIONS = 16;

  // Domain crossing queues and the peripheral side
  localparam int unsigned BRIDGE_DEPTH = 4;
  localparam int unsigned TRACE_DEPTH = 32;
  localparam int unsigned SCRATCH_COUNT = 16;
  localparam int unsigned IRQ_COUNT = 4;

  // Test-point groups, one tp_en bit each
  localparam int unsigned TP_GROUPS = 16;
  localparam int unsigned TP_REGFILE_LOAD = 0;
  localparam int unsigned TP_BTB_LOAD = 1;
  localparam int unsigned TP_FETCH = 2;
  localparam int unsigned TP_REGION_LOAD = 3;
  localparam int unsigned TP_CSR_LOAD = 4;
  localparam int unsigned TP_CSR_READ = 5;
  localparam int unsigned TP_REGION_READ = 6;
  localparam int unsigned TP_BRIDGE_LOAD = 7;
  localparam int unsigned TP_BUS_ACCESS = 8;
  localparam int unsigned TP_PERIPH_LOAD = 9;
  localparam int unsigned TP_TRACE_LOAD = 10;
  localparam int unsigned TP_SCRATCH_LOAD = 11;
  localparam int unsigned TP_MPU_OBSERVE = 12;
  localparam int unsigned TP_COUNTER = 13;
  localparam int unsigned TP_CSR_READ_NARROW = 14;
  localparam int unsigned TP_BUS_HANDSHAKE = 15;

  typedef logic [TP_GROUPS-1:0] tp_groups_t;

  typedef logic [XLEN-1:0] word_t;
  typedef logic [REG_INDEX_WIDTH-1:0] reg_index_t;

  // Major opcodes, instruction bits [31:26]
  typedef enum logic [5:0] {
    OPC_OP   = 6'h00,
    OPC_ADDI = 6'h08,
    OPC_ANDI = 6'h09,
    OPC_ORI  = 6'h0A,
    OPC_XORI = 6'h0B,
    OPC_SLTI = 6'h0C,
    OPC_SLLI = 6'h0D,
    OPC_SRLI = 6'h0E,
    OPC_SRAI = 6'h0F,
    OPC_LW   = 6'h10,
    OPC_SW   = 6'h11,
    OPC_LBU  = 6'h12,
    OPC_SB   = 6'h13,
    OPC_BEQ  = 6'h18,
    OPC_BNE  = 6'h19,
    OPC_BLT  = 6'h1A,
    OPC_BGE  = 6'h1B,
    OPC_BLTU = 6'h1C,
    OPC_BGEU = 6'h1D,
    OPC_JAL  = 6'h20,
    OPC_JALR = 6'h21,
    OPC_LUI  = 6'h24,
    OPC_MDS  = 6'h28,
    OPC_CSRR = 6'h30,
    OPC_CSRW = 6'h31,
    OPC_ERET = 6'h38
  } opcode_e;

  typedef enum logic [3:0] {
    ALU_ADD  = 4'd0,
    ALU_SUB  = 4'd1,
    ALU_AND  = 4'd2,
    ALU_OR   = 4'd3,
    ALU_XOR  = 4'd4,
    ALU_SLL  = 4'd5,
    ALU_SRL  = 4'd6,
    ALU_SRA  = 4'd7,
    ALU_SLT  = 4'd8,
    ALU_SLTU = 4'd9,
    ALU_PASS = 4'd10,
    ALU_CLZ  = 4'd11
  } alu_op_e;

  typedef enum logic [2:0] {
    BR_NONE = 3'd0,
    BR_EQ   = 3'd1,
    BR_NE   = 3'd2,
    BR_LT   = 3'd3,
    BR_GE   = 3'd4,
    BR_LTU  = 3'd5,
    BR_GEU  = 3'd6,
    BR_JUMP = 3'd7
  } branch_e;

  typedef enum logic [1:0] {
    MDS_MUL  = 2'd0,
    MDS_DIV  = 2'd1,
    MDS_SQRT = 2'd2
  } mds_op_e;

  // Decoded instruction, ID to EX
  typedef struct packed {
    logic            valid;
    logic [XLEN-1:2] pc;
    alu_op_e         alu_op;
    branch_e         branch;
    logic            use_imm;
    logic            link;
    logic            jump_register;
    logic            load;
    logic            store;
    logic            byte_access;
    logic            mds;
    mds_op_e         mds_op;
    logic            csr_read;
    logic            csr_write;
    logic            eret;
    logic            illegal;
    logic            predicted_taken;
    logic [XLEN-1:2] predicted_target;
    logic            writes_rd;
    reg_index_t      rd;
    word_t           imm;
  } decoded_t;

  // EX to MEM
  typedef struct packed {
    logic       valid;
    logic       load;
    logic       store;
    logic       byte_access;
    logic       writes_rd;
    reg_index_t rd;
    word_t      result;
    word_t      store_data;
  } memory_stage_t;

  // Core to peripheral side, one bus request
  typedef struct packed {
    logic [XLEN-1:2] addr;
    word_t           data;
    logic [3:0]      strobe;
    logic            write;
    logic [1:0]      tag;
  } bus_request_t;

  typedef struct packed {
    word_t      data;
    logic       error;
    logic [1:0] tag;
  } bus_response_t;

  // Protection region
  typedef struct packed {
    logic            enable;
    logic            read;
    logic            write;
    logic [XLEN-1:2] base;
    logic [XLEN-1:2] limit;
  } region_t;

endpackage
