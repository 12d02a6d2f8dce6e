// In-order core of the reference partition, domain A
//
// Five stages: fetch, decode with register read, execute, memory and
// write-back. Branches resolve in execute against the fetch prediction, and
// traps and interrupts are taken there too. Multiply, divide and square root
// run in separate units that write back through a scoreboard, so the pipeline
// only waits for them when an instruction needs their result.
module uvl_rp_core
  import uvl_rp_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    output logic                     ifetch_req,
    output logic          [XLEN-1:2] ifetch_addr,
    input  logic                     ifetch_valid,
    input  word_t                    ifetch_data,
    output logic                     request_valid,
    output bus_request_t             request,
    input  logic                     request_ready,
    input  logic                     response_valid,
    input  bus_response_t            response,
    output logic                     response_pop,
    input  logic                     irq_level,
    output logic                     trace_valid,
    output logic          [XLEN-1:2] trace_pc,
    output word_t                    trace_data,
    input  tp_groups_t               tp_active,
    output tp_groups_t               tp_loaded
);

  localparam logic [4:0] CAUSE_ILLEGAL = 5'd2;
  localparam logic [4:0] CAUSE_LOAD_FAULT = 5'd5;
  localparam logic [4:0] CAUSE_STORE_FAULT = 5'd7;
  localparam logic [4:0] CAUSE_INTERRUPT = 5'd16;

  // Fetch
  logic                  redirect_valid;
  logic       [XLEN-1:2] redirect_pc;
  logic                  btb_update_valid;
  logic                  btb_update_taken;
  logic       [XLEN-1:2] btb_update_target;
  logic                  fetch_valid;
  word_t                 fetch_instruction;
  logic       [XLEN-1:2] fetch_pc;
  logic                  fetch_predicted_taken;
  logic       [XLEN-1:2] fetch_predicted_target;
  logic                  fetch_pop;

  // Execute stage register
  decoded_t              execute_q;
  reg_index_t            execute_source_a_q;
  reg_index_t            execute_source_b_q;
  word_t                 execute_operand_a_q;
  word_t                 execute_operand_b_q;

  uvl_rp_fetch u_fetch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ifetch_req            (ifetch_req),
      .ifetch_addr           (ifetch_addr),
      .ifetch_valid          (ifetch_valid),
      .ifetch_data           (ifetch_data),
      .redirect_valid        (redirect_valid),
      .redirect_pc           (redirect_pc),
      .btb_update_valid      (btb_update_valid),
      .btb_update_taken      (btb_update_taken),
      .btb_update_pc         (execute_q.pc),
      .btb_update_target     (btb_update_target),
      .fetch_valid           (fetch_valid),
      .fetch_instruction     (fetch_instruction),
      .fetch_pc              (fetch_pc),
      .fetch_predicted_taken (fetch_predicted_taken),
      .fetch_predicted_target(fetch_predicted_target),
      .fetch_pop             (fetch_pop),
      .tp_btb_load           (tp_loaded[TP_BTB_LOAD]),
      .tp_btb_tag            (tp_active[TP_BTB_LOAD]),
      .tp_fetch_valid        (tp_active[TP_FETCH]),
      .tp_queue_load         (tp_loaded[TP_FETCH])
  );

  // Decode
  decoded_t   decoded;
  reg_index_t source_a;
  reg_index_t source_b;
  logic       reads_a;
  logic       reads_b;

  uvl_rp_decode u_decode (
      .instruction     (fetch_instruction),
      .pc              (fetch_pc),
      .predicted_taken (fetch_predicted_taken),
      .predicted_target(fetch_predicted_target),
      .decoded         (decoded),
      .source_a        (source_a),
      .source_b        (source_b),
      .reads_a         (reads_a),
      .reads_b         (reads_b)
  );

  // Register file, written from the write-back register
  logic       writeback_valid_q;
  reg_index_t writeback_rd_q;
  word_t      writeback_data_q;
  word_t      register_a;
  word_t      register_b;

  uvl_rp_regfile u_regfile (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_a_index(source_a),
      .read_a_data (register_a),
      .read_b_index(source_b),
      .read_b_data (register_b),
      .write_enable(writeback_valid_q),
      .write_index (writeback_rd_q),
      .write_data  (writeback_data_q),
      .tp_load     (tp_loaded[TP_REGFILE_LOAD])
  );

  // Issue checks
  logic                 memory_stall;
  logic [REG_COUNT-1:0] busy_q;
  logic [MDS_UNITS-1:0] mds_idle;
  logic                 decode_hazard;
  logic                 decode_advance;
  logic                 execute_mds_pending;
  logic                 mds_unit_free;

  assign execute_mds_pending = execute_q.valid && execute_q.mds;
  assign mds_unit_free = ($countones(mds_idle) > (execute_mds_pending ? 1 : 0));

  assign decode_hazard =
      (reads_a && busy_q[source_a]) || (reads_b && busy_q[source_b]) ||
      (decoded.writes_rd && busy_q[decoded.rd]) ||
      (execute_q.valid && execute_q.load && execute_q.writes_rd &&
       ((reads_a && execute_q.rd == source_a) || (reads_b && execute_q.rd == source_b))) ||
      (decoded.mds && !mds_unit_free) ||
      (execute_q.valid && (execute_q.csr_write || execute_q.eret));

  assign decode_advance = fetch_valid && !decode_hazard && !memory_stall && !redirect_valid;
  assign fetch_pop = decode_advance;

  // Operands read in decode, with the write in the same cycle passed through
  word_t decode_operand_a;
  word_t decode_operand_b;

  assign decode_operand_a = (writeback_valid_q && writeback_rd_q == source_a && source_a != '0) ?
      writeback_data_q : register_a;
  assign decode_operand_b = (writeback_valid_q && writeback_rd_q == source_b && source_b != '0) ?
      writeback_data_q : register_b;

  // Execute operands with bypass from memory and write-back
  memory_stage_t memory_stage;
  word_t         operand_a;
  word_t         operand_b;
  word_t         alu_b;

  function automatic word_t bypass(input reg_index_t source, input word_t stored,
                                   input memory_stage_t memory, input logic writeback_valid,
                                   input reg_index_t writeback_rd, input word_t writeback_data);
    if (source == '0) return '0;
    if (memory.valid && memory.writes_rd && !memory.load && memory.rd == source)
      return memory.result;
    if (writeback_valid && writeback_rd == source) return writeback_data;
    return stored;
  endfunction

  assign operand_a = bypass(
      execute_source_a_q,
      execute_operand_a_q,
      memory_stage,
      writeback_valid_q,
      writeback_rd_q,
      writeback_data_q
  );
  assign operand_b = bypass(
      execute_source_b_q,
      execute_operand_b_q,
      memory_stage,
      writeback_valid_q,
      writeback_rd_q,
      writeback_data_q
  );
  assign alu_b = execute_q.use_imm ? execute_q.imm : operand_b;

  word_t alu_result;

  uvl_rp_alu u_alu (
      .operation(execute_q.alu_op),
      .operand_a(operand_a),
      .operand_b(alu_b),
      .result   (alu_result)
  );

  // Branch resolution
  logic            branch_taken;
  logic [XLEN-1:2] branch_target;
  logic [XLEN-1:2] sequential_pc;
  logic            is_branch;
  logic            mispredict;
  logic            operands_equal;
  logic            operands_less;
  logic            operands_less_unsigned;

  assign operands_equal         = (operand_a == operand_b);
  assign operands_less          = $signed(operand_a) < $signed(operand_b);
  assign operands_less_unsigned = operand_a < operand_b;
  assign sequential_pc          = execute_q.pc + 1'b1;

  always_comb begin
    unique case (execute_q.branch)
      BR_EQ:   branch_taken = operands_equal;
      BR_NE:   branch_taken = !operands_equal;
      BR_LT:   branch_taken = operands_less;
      BR_GE:   branch_taken = !operands_less;
      BR_LTU:  branch_taken = operands_less_unsigned;
      BR_GEU:  branch_taken = !operands_less_unsigned;
      BR_JUMP: branch_taken = 1'b1;
      default: branch_taken = 1'b0;
    endcase
  end

  word_t jump_register_target;

  assign jump_register_target = operand_a + execute_q.imm;
  assign branch_target = execute_q.jump_register ? jump_register_target[XLEN-1:2] :
      execute_q.pc + execute_q.imm[XLEN-3:0];
  assign is_branch = execute_q.valid && (execute_q.branch != BR_NONE);
  assign mispredict = is_branch && ((branch_taken != execute_q.predicted_taken) ||
      (branch_taken && execute_q.predicted_target != branch_target));

  // Control and status registers, protection check and traps
  word_t                     csr_read_data;
  logic                      csr_read_illegal;
  logic                      irq_take;
  logic    [       XLEN-1:2] trap_vector;
  logic    [       XLEN-1:2] exception_pc;
  region_t [MPU_REGIONS-1:0] regions;
  logic    [MPU_REGIONS-1:0] region_above_base;
  logic    [MPU_REGIONS-1:0] region_below_limit;
  logic                      protection_fault;
  logic                      trap_valid;
  logic    [            4:0] trap_cause;
  logic                      execute_active;
  logic                      execute_retire;
  logic                      bus_error;

  assign execute_active = execute_q.valid && !memory_stall;

  uvl_rp_mpu u_mpu (
      .regions    (regions),
      .access     (execute_q.valid && (execute_q.load || execute_q.store)),
      .write      (execute_q.store),
      .address    (alu_result[XLEN-1:2]),
      .fault      (protection_fault),
      .above_base (region_above_base),
      .below_limit(region_below_limit)
  );

  always_comb begin
    trap_valid = 1'b0;
    trap_cause = '0;
    if (execute_active) begin
      if (irq_take) begin
        trap_valid = 1'b1;
        trap_cause = CAUSE_INTERRUPT;
      end else if (execute_q.illegal || (execute_q.csr_read && csr_read_illegal)) begin
        trap_valid = 1'b1;
        trap_cause = CAUSE_ILLEGAL;
      end else if (protection_fault) begin
        trap_valid = 1'b1;
        trap_cause = execute_q.store ? CAUSE_STORE_FAULT : CAUSE_LOAD_FAULT;
      end
    end
  end

  assign execute_retire = execute_active && !trap_valid;

  uvl_rp_csr u_csr (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_addr   (execute_q.imm[CSR_ADDR_WIDTH-1:0]),
      .read_data   (csr_read_data),
      .read_illegal(csr_read_illegal),
      .write_valid (execute_retire && execute_q.csr_write),
      .write_addr  (execute_q.imm[CSR_ADDR_WIDTH-1:0]),
      .write_data  (operand_a),
      .retire      (execute_retire),
      .trap_valid  (trap_valid),
      .trap_pc     (execute_q.pc),
      .trap_cause  (trap_cause),
      .eret        (execute_retire && execute_q.eret),
      .irq_level   (irq_level),
      .bus_error   (bus_error),
      .irq_take    (irq_take),
      .trap_vector (trap_vector),
      .exception_pc(exception_pc),
      .regions     (regions),
      .tp_active   (tp_active),
      .tp_loaded   (tp_loaded)
  );

  // Redirect and prediction update
  always_comb begin
    redirect_valid = 1'b0;
    redirect_pc    = branch_target;
    if (trap_valid) begin
      redirect_valid = 1'b1;
      redirect_pc    = trap_vector;
    end else if (execute_retire && execute_q.eret) begin
      redirect_valid = 1'b1;
      redirect_pc    = exception_pc;
    end else if (execute_retire && execute_q.csr_write) begin
      redirect_valid = 1'b1;
      redirect_pc    = sequential_pc;
    end else if (execute_retire && mispredict) begin
      redirect_valid = 1'b1;
      redirect_pc    = branch_taken ? branch_target : sequential_pc;
    end
  end

  assign btb_update_valid = execute_retire && is_branch && (branch_taken || execute_q.predicted_taken);
  assign btb_update_taken = branch_taken;
  assign btb_update_target = branch_target;

  // Multiply, divide and square-root units, first idle unit takes the operation
  logic       [MDS_UNITS-1:0] mds_issue;
  logic       [MDS_UNITS-1:0] mds_result_valid;
  logic       [MDS_UNITS-1:0] mds_result_ready;
  word_t      [MDS_UNITS-1:0] mds_result_data;
  reg_index_t [MDS_UNITS-1:0] mds_result_rd;
  logic                       mds_start;

  assign mds_start = execute_retire && execute_q.mds;

  always_comb begin
    mds_issue = '0;
    for (int unit = MDS_UNITS - 1; unit >= 0; unit--) begin
      if (mds_idle[unit]) mds_issue = MDS_UNITS'(1) << unit;
    end
    if (!mds_start) mds_issue = '0;
  end

  for (genvar unit = 0; unit < MDS_UNITS; unit++) begin : g_mds
    uvl_rp_mds u_mds (
        .clk         (clk),
        .rst_n       (rst_n),
        .issue_valid (mds_issue[unit]),
        .issue_op    (execute_q.mds_op),
        .issue_x     (operand_a),
        .issue_y     (operand_b),
        .issue_rd    (execute_q.rd),
        .mds_idle    (mds_idle[unit]),
        .result_valid(mds_result_valid[unit]),
        .result_data (mds_result_data[unit]),
        .result_rd   (mds_result_rd[unit]),
        .result_ready(mds_result_ready[unit])
    );
  end

  // Execute stage register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      execute_q          <= '0;
      execute_source_a_q <= '0;
      execute_source_b_q <= '0;
    end else if (redirect_valid) begin
      execute_q.valid <= 1'b0;
    end else if (decode_advance) begin
      execute_q          <= decoded;
      execute_source_a_q <= reads_a ? source_a : '0;
      execute_source_b_q <= reads_b ? source_b : '0;
    end else if (!memory_stall) begin
      execute_q.valid <= 1'b0;
    end
  end

  // Observe points: every region comparator, folded into operand B
  word_t region_observe;

  assign region_observe = {region_below_limit, region_above_base} & {XLEN{tp_active[TP_MPU_OBSERVE]}};

  // Held operands follow the bypass so that a producer leaving write-back is not lost
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      execute_operand_a_q <= '0;
      execute_operand_b_q <= '0;
    end else if (decode_advance) begin
      execute_operand_a_q <= decode_operand_a;
      execute_operand_b_q <= decode_operand_b ^ region_observe;
    end else begin
      execute_operand_a_q <= operand_a;
      execute_operand_b_q <= operand_b ^ region_observe;
    end
  end

  // Memory stage
  memory_stage_t execute_result;
  logic          lsu_writeback_valid;
  reg_index_t    lsu_writeback_rd;
  word_t         lsu_writeback_data;

  always_comb begin
    execute_result = '{
        valid: execute_retire && !execute_q.mds,
        load: execute_q.load,
        store: execute_q.store,
        byte_access: execute_q.byte_access,
        writes_rd: execute_q.writes_rd && !execute_q.mds,
        rd: execute_q.rd,
        result: alu_result,
        store_data: operand_b
    };
    if (execute_q.link) execute_result.result = {sequential_pc, 2'b00};
    if (execute_q.csr_read) execute_result.result = csr_read_data;
  end

  uvl_rp_lsu u_lsu (
      .clk            (clk),
      .rst_n          (rst_n),
      .execute_stage  (execute_result),
      .execute_enable (!memory_stall),
      .memory_stall   (memory_stall),
      .memory_stage   (memory_stage),
      .writeback_valid(lsu_writeback_valid),
      .writeback_rd   (lsu_writeback_rd),
      .writeback_data (lsu_writeback_data),
      .request_valid  (request_valid),
      .request        (request),
      .request_ready  (request_ready),
      .response_valid (response_valid),
      .response       (response),
      .response_pop   (response_pop),
      .bus_error      (bus_error)
  );

  // Write-back, memory stage first, then the units in order
  logic       mds_writeback;
  reg_index_t mds_writeback_rd;
  word_t      mds_writeback_data;

  always_comb begin
    mds_result_ready   = '0;
    mds_writeback      = 1'b0;
    mds_writeback_rd   = '0;
    mds_writeback_data = '0;
    for (int unit = MDS_UNITS - 1; unit >= 0; unit--) begin
      if (mds_result_valid[unit] && !lsu_writeback_valid) begin
        mds_result_ready   = MDS_UNITS'(1) << unit;
        mds_writeback      = 1'b1;
        mds_writeback_rd   = mds_result_rd[unit];
        mds_writeback_data = mds_result_data[unit];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writeback_valid_q <= 1'b0;
      writeback_rd_q    <= '0;
      writeback_data_q  <= '0;
    end else begin
      writeback_valid_q <= lsu_writeback_valid || mds_writeback;
      if (lsu_writeback_valid) begin
        writeback_rd_q   <= lsu_writeback_rd;
        writeback_data_q <= lsu_writeback_data;
      end else if (mds_writeback) begin
        writeback_rd_q   <= mds_writeback_rd;
        writeback_data_q <= mds_writeback_data;
      end
    end
  end

  // Scoreboard of unit destinations
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      for (int index = 1; index < REG_COUNT; index++) begin
        if (mds_start && execute_q.rd == reg_index_t'(index)) begin
          busy_q[index] <= 1'b1;
        end else if (mds_writeback && mds_writeback_rd == reg_index_t'(index)) begin
          busy_q[index] <= 1'b0;
        end
      end
    end
  end

  // Trace of retired instructions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace_valid <= 1'b0;
      trace_pc    <= '0;
      trace_data  <= '0;
    end else begin
      trace_valid <= execute_retire;
      if (execute_retire) begin
        trace_pc   <= execute_q.pc;
        trace_data <= execute_result.result;
      end
    end
  end

endmodule
