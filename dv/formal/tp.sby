# Test-point enables of uvl_seq, uvl_isol and uvl_occ together, with one
# Q-channel port, one partition scan-enable stage, at most 2 intervals of 2
# patterns and shifts of 1 or 2. Bounded proof of every property at a depth
# of 72 steps (36 clk cycles). That depth holds a run's entry and first
# commit, a capture train of the shortest settings and the next interval's
# commit, or an exit inside a train, which a cover run of the same wrapper
# reaches in 53 and 59 steps. tp_mode is also proved in full, for uvl_occ
# alone, by the clock controller proof.

[options]
mode bmc
depth 72
multiclock on

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D TP_TIMING -U SYNTHESIS uvl_table_pkg.sv uvl_pkg.sv uvl_clock_gate.sv uvl_sync.sv uvl_reset_sync.sv uvl_seq_window.sv uvl_seq_capture.sv uvl_seq_toggle.sv uvl_seq_slot.sv uvl_seq_stream.sv uvl_seq.sv uvl_occ.sv uvl_isol.sv uvl_tp_formal.sv --top uvl_tp_formal
read_verilog -formal -DFORMAL_WRAPPER=uvl_tp_formal uvl_formal_clocks.v
prep -flatten -top uvl_formal_clocks

[files]
../../rtl/uvl_table_pkg.sv
../../rtl/uvl_pkg.sv
../../rtl/wrap/uvl_clock_gate.sv
../../rtl/wrap/uvl_sync.sv
../../rtl/wrap/uvl_reset_sync.sv
../../rtl/uvl_seq_window.sv
../../rtl/uvl_seq_capture.sv
../../rtl/uvl_seq_toggle.sv
../../rtl/uvl_seq_slot.sv
../../rtl/uvl_seq_stream.sv
../../rtl/uvl_seq.sv
../../rtl/uvl_occ.sv
../../rtl/uvl_isol.sv
uvl_tp_formal.sv
uvl_formal_clocks.v
