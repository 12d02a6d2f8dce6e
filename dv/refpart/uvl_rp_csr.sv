// Control and status registers, counters and protection region registers
module uvl_rp_csr
  import uvl_rp_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic       [CSR_ADDR_WIDTH-1:0] read_addr,
    output word_t                           read_data,
    output logic                            read_illegal,
    input  logic                            write_valid,
    input  logic       [CSR_ADDR_WIDTH-1:0] write_addr,
    input  word_t                           write_data,
    input  logic                            retire,
    input  logic                            trap_valid,
    input  logic       [          XLEN-1:2] trap_pc,
    input  logic       [               4:0] trap_cause,
    input  logic                            eret,
    input  logic                            irq_level,
    input  logic                            bus_error,
    output logic                            irq_take,
    output logic       [          XLEN-1:2] trap_vector,
    output logic       [          XLEN-1:2] exception_pc,
    output region_t    [   MPU_REGIONS-1:0] regions,
    input  tp_groups_t                      tp_active,
    output tp_groups_t                      tp_loaded
);

  localparam logic [CSR_ADDR_WIDTH-1:0] CSR_STATUS = 12'h300;
  localparam logic [CSR_ADDR_WIDTH-1:0] CSR_VECTOR = 12'h305;
  localparam logic [CSR_ADDR_WIDTH-1:0] CSR_SCRATCH = 12'h340;
  localparam logic [CSR_ADDR_WIDTH-1:0] CSR_EPC = 12'h341;
  localparam logic [CSR_ADDR_WIDTH-1:0] CSR_CAUSE = 12'h342;
  localparam logic [CSR_ADDR_WIDTH-1:0] CSR_BUS_ERRORS = 12'h7C0;
  localparam logic [CSR_ADDR_WIDTH-1:0] CSR_CYCLE = 12'hB00;
  localparam logic [CSR_ADDR_WIDTH-1:0] CSR_RETIRED = 12'hB02;
  localparam logic [CSR_ADDR_WIDTH-1:0] CSR_CYCLE_HIGH = 12'hB80;
  localparam logic [CSR_ADDR_WIDTH-1:0] CSR_RETIRED_HIGH = 12'hB82;
  localparam logic [CSR_ADDR_WIDTH-1:0] CSR_REGION_BASE = 12'h800;

  typedef struct packed {
    logic interrupt_enable;
    logic interrupt_enable_previous;
  } status_t;

  status_t                   status_q;
  logic    [       XLEN-1:2] vector_q;
  word_t                     scratch_q;
  logic    [       XLEN-1:2] epc_q;
  logic    [            4:0] cause_q;
  logic    [           15:0] bus_errors_q;
  logic    [           63:0] cycle_q;
  logic    [           63:0] retired_q;
  region_t [MPU_REGIONS-1:0] region_q;

  // Write decodes, each with a control point that loads the register
  logic                      write_status;
  logic                      write_vector;
  logic                      write_scratch;
  logic                      write_epc;
  logic                      write_cause;
  logic                      write_bus_errors;

  assign write_status = (write_valid && write_addr == CSR_STATUS) || tp_loaded[TP_CSR_LOAD];
  assign write_vector = (write_valid && write_addr == CSR_VECTOR) || tp_loaded[TP_CSR_LOAD];
  assign write_scratch = (write_valid && write_addr == CSR_SCRATCH) || tp_loaded[TP_CSR_LOAD];
  assign write_epc = (write_valid && write_addr == CSR_EPC) || tp_loaded[TP_CSR_LOAD];
  assign write_cause = (write_valid && write_addr == CSR_CAUSE) || tp_loaded[TP_CSR_LOAD];
  assign write_bus_errors = (write_valid && write_addr == CSR_BUS_ERRORS) || tp_loaded[TP_CSR_LOAD];

  // Region registers sit at two addresses each: base with permissions, then limit with enable
  logic                           write_region;
  logic [$clog2(MPU_REGIONS)-1:0] write_region_index;
  logic [        MPU_REGIONS-1:0] region_load;

  assign write_region = write_valid && (write_addr[CSR_ADDR_WIDTH-1:$clog2(
      MPU_REGIONS
  )+1] == CSR_REGION_BASE[CSR_ADDR_WIDTH-1:$clog2(
      MPU_REGIONS
  )+1]);
  assign write_region_index = write_addr[$clog2(MPU_REGIONS):1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else if (trap_valid) begin
      status_q <= '{interrupt_enable: 1'b0, interrupt_enable_previous: status_q.interrupt_enable};
    end else if (eret) begin
      status_q.interrupt_enable <= status_q.interrupt_enable_previous;
    end else if (write_status) begin
      status_q <= '{interrupt_enable: write_data[0], interrupt_enable_previous: write_data[1]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vector_q  <= '0;
      scratch_q <= '0;
    end else begin
      if (write_vector) vector_q <= write_data[XLEN-1:2];
      if (write_scratch) scratch_q <= write_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epc_q   <= '0;
      cause_q <= '0;
    end else if (trap_valid) begin
      epc_q   <= trap_pc;
      cause_q <= trap_cause;
    end else begin
      if (write_epc) epc_q <= write_data[XLEN-1:2];
      if (write_cause) cause_q <= write_data[4:0];
    end
  end

  // Counters in 16-bit segments. The carry into a segment needs every bit
  // below it at one, so a control point forces it and each segment counts alone.
  localparam int unsigned COUNTER_SEGMENT = 16;
  localparam int unsigned COUNTER_SEGMENTS = 64 / COUNTER_SEGMENT;

  logic [COUNTER_SEGMENTS-1:0] cycle_carry;
  logic [COUNTER_SEGMENTS-1:0] retired_carry;
  logic [                63:0] cycle_next;
  logic [                63:0] retired_next;

  for (genvar segment = 0; segment < COUNTER_SEGMENTS; segment++) begin : g_counter
    if (segment == 0) begin : g_first
      assign cycle_carry[segment]   = 1'b1;
      assign retired_carry[segment] = 1'b1;
    end else begin : g_upper
      assign cycle_carry[segment] = (cycle_carry[segment-1] &&
          (&cycle_q[COUNTER_SEGMENT*(segment-1)+:COUNTER_SEGMENT])) || tp_active[TP_COUNTER];
      assign retired_carry[segment] = (retired_carry[segment-1] &&
          (&retired_q[COUNTER_SEGMENT*(segment-1)+:COUNTER_SEGMENT])) || tp_active[TP_COUNTER];
    end

    assign cycle_next[COUNTER_SEGMENT*segment+:COUNTER_SEGMENT] =
        cycle_q[COUNTER_SEGMENT*segment+:COUNTER_SEGMENT] + COUNTER_SEGMENT'(cycle_carry[segment]);
    assign retired_next[COUNTER_SEGMENT*segment+:COUNTER_SEGMENT] =
        retired_q[COUNTER_SEGMENT*segment+:COUNTER_SEGMENT] + COUNTER_SEGMENT'(retired_carry[segment]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else if (write_valid && write_addr == CSR_CYCLE) begin
      cycle_q[31:0] <= write_data;
    end else if (write_valid && write_addr == CSR_CYCLE_HIGH) begin
      cycle_q[63:32] <= write_data;
    end else begin
      cycle_q <= cycle_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_q <= '0;
    end else if (write_valid && write_addr == CSR_RETIRED) begin
      retired_q[31:0] <= write_data;
    end else if (write_valid && write_addr == CSR_RETIRED_HIGH) begin
      retired_q[63:32] <= write_data;
    end else if (retire) begin
      retired_q <= retired_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_errors_q <= '0;
    end else if (write_bus_errors) begin
      bus_errors_q <= write_data[15:0];
    end else if (bus_error && bus_errors_q != '1) begin
      bus_errors_q <= bus_errors_q + 1'b1;
    end
  end

  for (genvar region = 0; region < MPU_REGIONS; region++) begin : g_region
    assign region_load[region] = (write_region && write_region_index == $clog2(
        MPU_REGIONS
    )'(region)) || tp_loaded[TP_REGION_LOAD];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        region_q[region] <= '0;
      end else if (region_load[region]) begin
        if (!write_addr[0]) begin
          region_q[region].base  <= write_data[XLEN-1:2];
          region_q[region].write <= write_data[1];
          region_q[region].read  <= write_data[0];
        end else begin
          region_q[region].limit  <= write_data[XLEN-1:2];
          region_q[region].enable <= write_data[0];
        end
      end
    end
  end

  // Read mux. Control points steer the 12-bit address toward the registers:
  // bits 9:8 are 1 and bits 5:3 are 0 in every address below except the
  // regions, and bits 2 and 0 are 0 in all but the vector and EPC.
  logic    [CSR_ADDR_WIDTH-1:0] read_address;
  region_t                      read_region;
  logic                         read_select_region;

  always_comb begin
    read_address    = read_addr;
    read_address[9] = read_addr[9] || tp_active[TP_CSR_READ];
    read_address[8] = read_addr[8] || tp_active[TP_CSR_READ];
    read_address[5] = read_addr[5] && !tp_active[TP_CSR_READ];
    read_address[4] = read_addr[4] && !tp_active[TP_CSR_READ];
    read_address[3] = read_addr[3] && !tp_active[TP_CSR_READ];
    read_address[2] = read_addr[2] && !tp_active[TP_CSR_READ_NARROW];
    read_address[0] = read_addr[0] && !tp_active[TP_CSR_READ_NARROW];
  end

  assign read_region = region_q[read_address[$clog2(MPU_REGIONS):1]];
  assign read_select_region = (read_address[CSR_ADDR_WIDTH-1:$clog2(
      MPU_REGIONS
  )+1] == CSR_REGION_BASE[CSR_ADDR_WIDTH-1:$clog2(
      MPU_REGIONS
  )+1]) || tp_active[TP_REGION_READ];

  always_comb begin
    read_data    = '0;
    read_illegal = 1'b0;
    if (read_select_region) begin
      read_data = read_address[0] ? {read_region.limit, 1'b0, read_region.enable}
                                  : {read_region.base, read_region.write, read_region.read};
    end else begin
      unique case (read_address)
        CSR_STATUS:       read_data = word_t'(status_q);
        CSR_VECTOR:       read_data = {vector_q, 2'b00};
        CSR_SCRATCH:      read_data = scratch_q;
        CSR_EPC:          read_data = {epc_q, 2'b00};
        CSR_CAUSE:        read_data = word_t'(cause_q);
        CSR_BUS_ERRORS:   read_data = word_t'(bus_errors_q);
        CSR_CYCLE:        read_data = cycle_q[31:0];
        CSR_CYCLE_HIGH:   read_data = cycle_q[63:32];
        CSR_RETIRED:      read_data = retired_q[31:0];
        CSR_RETIRED_HIGH: read_data = retired_q[63:32];
        default:          read_illegal = 1'b1;
      endcase
    end
  end

  assign irq_take     = irq_level && status_q.interrupt_enable;
  assign trap_vector  = vector_q;
  assign exception_pc = epc_q;
  assign regions      = region_q;

  // Load control points act only while the cycle counter is odd, so storage
  // loads in some capture cycles and holds in the others and both paths see a
  // launch. The gating stays here so that no other net names the flop.
  assign tp_loaded    = tp_active & {TP_GROUPS{cycle_q[0]}};

endmodule
