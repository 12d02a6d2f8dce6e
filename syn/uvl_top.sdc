# Timing constraints for uvl_top

set clk_period 3125
set tck_period 25000

# Clocks
# clk_b is divided from clk outside the block, so its rising edges line up
# with every other clk rising edge and the two are timed as one synchronous
# pair.
create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name clk_b -period [expr {2 * $clk_period}] \
  -waveform [list 0 $clk_period] [get_ports clk_b]
create_clock -name tck -period $tck_period [get_ports tck]

# tck and clk crossings
# The only paths between tck and clk are inside the TAP handshake wrapper. The
# request and acknowledge levels enter two-flop synchronizers, and each data
# word (request towards clk, response towards tck) is held stable from before
# its level rises until after the other side has seen it, so it is sampled at
# least two destination cycles after it settles. No path between the two
# clocks is timed.
set_clock_groups -asynchronous -group {clk clk_b} -group {tck}

# Inputs on clk
set clk_inputs [get_ports {rst_n apb_paddr* apb_psel apb_penable apb_pwrite \
  apb_pwdata* apb_pstrb* apb_pprot* tester_si* chain_so* q_acceptn* q_deny* \
  q_active* rh_ack droop_warn otp_rvalid otp_rdata* otp_rcheck* otp_rerror}]
set_input_delay -clock clk -max 800 $clk_inputs
set_input_delay -clock clk -min 100 $clk_inputs

# Outputs on clk
set clk_outputs [get_ports {apb_prdata* apb_pready apb_pslverr tester_so* \
  chain_si* scan_en q_reqn* clamp_en rh_req otp_req otp_addr* safe_err_p \
  safe_err_n}]
set_output_delay -clock clk -max 800 $clk_outputs
set_output_delay -clock clk -min -50 $clk_outputs

# Inputs on clk_b
set_input_delay -clock clk_b -max 800 [get_ports rst_b_n]
set_input_delay -clock clk_b -min 100 [get_ports rst_b_n]

# TAP
# tap_tms and tap_tdi are sampled on the rising edge. tap_tdo and tap_tdo_en
# leave falling-edge flops, so they have half a tck period to reach the
# tester, which samples them on the next rising edge.
set tck_inputs [get_ports {trst_n tap_tms tap_tdi}]
set tck_outputs [get_ports {tap_tdo tap_tdo_en}]
set_input_delay -clock tck -max 6000 $tck_inputs
set_input_delay -clock tck -min 500 $tck_inputs
set_output_delay -clock tck -max 6000 $tck_outputs
set_output_delay -clock tck -min -500 $tck_outputs

# Scan chain ports
# The partition has at least two clk cycles from a shift or capture edge to
# chain_so and from chain_si to the shift edge, because shift edges are four
# clk edges apart and the sampling edges sit between them.
set chain_ports [get_ports {chain_si* chain_so*}]
set_multicycle_path -setup 2 -through $chain_ports
set_multicycle_path -hold 1 -through $chain_ports

# Asynchronous inputs
# These only enter two-flop synchronizers, so no clk relation exists to time.
set_false_path -from [get_ports {q_acceptn* q_deny* q_active* rh_ack droop_warn}]

# Resets
# Resets are asserted asynchronously and released through reset
# synchronizers, so the raw ports carry no timed path.
set_false_path -from [get_ports {rst_n rst_b_n trst_n}]
