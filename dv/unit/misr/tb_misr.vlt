`verilator_config

// The testbench forces the MISR and snapshot registers to plant flop errors
lint_off -rule MULTIDRIVEN -file "*rtl/uvl_misr.sv" -match "*misr_signature_q*"
lint_off -rule MULTIDRIVEN -file "*rtl/uvl_misr.sv" -match "*misr_snapshot_q*"
lint_off -rule MULTIDRIVEN -file "*rtl/uvl_misr.sv" -match "*misr_snapshot_tag*"
