`verilator_config

// The testbench forces the MISR register to plant a flop error
lint_off -rule MULTIDRIVEN -file "*rtl/uvl_misr.sv" -match "*misr_signature_q*"
