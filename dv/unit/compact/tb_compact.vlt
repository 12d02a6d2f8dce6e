`verilator_config

// The testbench forces the checked registers to plant flop errors
lint_off -rule MULTIDRIVEN -file "*rtl/uvl_compact.sv"
