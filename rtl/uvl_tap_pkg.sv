// TAP states, instruction codes and the REG_ACCESS words
package uvl_tap_pkg;
  import uvl_pkg::*;

  localparam int unsigned TAP_IR_W = 5;
  localparam int unsigned TAP_IDCODE_W = 32;
  localparam int unsigned TAP_ACCESS_W = 45;

  localparam logic [TAP_IR_W-1:0] TAP_IR_CAPTURE = 5'b00001;
  localparam logic [TAP_IR_W-1:0] TAP_INSTR_IDCODE = 5'h01;
  localparam logic [TAP_IR_W-1:0] TAP_INSTR_REG_ACCESS = 5'h10;

  // IEEE 1149.1 controller states, in the customary encoding
  typedef enum logic [3:0] {
    TAP_EXIT2_DR         = 4'h0,
    TAP_EXIT1_DR         = 4'h1,
    TAP_SHIFT_DR         = 4'h2,
    TAP_PAUSE_DR         = 4'h3,
    TAP_SELECT_IR        = 4'h4,
    TAP_UPDATE_DR        = 4'h5,
    TAP_CAPTURE_DR       = 4'h6,
    TAP_SELECT_DR        = 4'h7,
    TAP_EXIT2_IR         = 4'h8,
    TAP_EXIT1_IR         = 4'h9,
    TAP_SHIFT_IR         = 4'hA,
    TAP_PAUSE_IR         = 4'hB,
    TAP_RUN_IDLE         = 4'hC,
    TAP_UPDATE_IR        = 4'hD,
    TAP_CAPTURE_IR       = 4'hE,
    TAP_TEST_LOGIC_RESET = 4'hF
  } tap_state_e;

  // Selected data register
  typedef struct packed {
    logic idcode;
    logic reg_access;
    logic bypass;
  } tap_select_t;

  // Controller strobes, each high in the state it names
  typedef struct packed {
    logic reset;
    logic capture_ir;
    logic shift_ir;
    logic update_ir;
    logic capture_dr;
    logic shift_dr;
    logic update_dr;
  } tap_strobe_t;

  // REG_ACCESS request, in shift order from bit 0
  typedef struct packed {
    logic                  write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
  } tap_access_req_t;

  typedef struct packed {
    logic                  error;
    logic [APB_DATA_W-1:0] rdata;
  } tap_access_rsp_t;

  // Answer of a request that rst_n cut short: refused, no data
  localparam tap_access_rsp_t TAP_ACCESS_RSP_DROPPED = '{error: 1'b1, rdata: '0};

endpackage
