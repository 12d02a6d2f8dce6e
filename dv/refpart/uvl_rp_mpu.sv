// Protection check of one data access against every region
module uvl_rp_mpu
  import uvl_rp_pkg::*;
(
    input  region_t [MPU_REGIONS-1:0] regions,
    input  logic                      access,
    input  logic                      write,
    input  logic    [       XLEN-1:2] address,
    output logic                      fault,
    output logic    [MPU_REGIONS-1:0] above_base,
    output logic    [MPU_REGIONS-1:0] below_limit
);

  // With no region enabled the check is off
  logic [MPU_REGIONS-1:0] enabled;
  logic [MPU_REGIONS-1:0] allowed;

  for (genvar region = 0; region < MPU_REGIONS; region++) begin : g_region
    logic in_region;

    assign enabled[region] = regions[region].enable;
    assign above_base[region] = (address >= regions[region].base);
    assign below_limit[region] = (address < regions[region].limit);
    assign in_region = above_base[region] && below_limit[region];
    assign allowed[region] = regions[region].enable && in_region &&
        (write ? regions[region].write : regions[region].read);
  end

  assign fault = access && (enabled != '0) && (allowed == '0);

endmodule
