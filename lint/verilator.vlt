`verilator_config

// Reset terms in checker disable iff clauses
// The linter counts the disable iff of a bound checker as a synchronous use of
// the reset, so every asynchronous reset that a checker watches is reported.
// The waiver matches reset names only, so mixed use of any other net is still
// caught.
lint_off -rule SYNCASYNCNET -file "*" -match "*: '*rst_n'"
lint_off -rule SYNCASYNCNET -file "*" -match "*: '*rst_b_n'"

// Reset synchronizer output stage
// The last stage of each reset synchronizer drives asynchronous resets, and
// the checkers bound to the units watch the same net in their disable iff.
lint_off -rule SYNCASYNCNET -file "*" -match "*: '*reset_stage_q'"

// Package constants
// The package also carries the constants of the specification that only the
// testbenches and the units outside this release use.
lint_off -rule UNUSEDPARAM -file "*rtl/uvl_pkg.sv"

// Field name abort
// The name clashes only with a reserved word of the generated simulation code,
// which Verilator renames on its own.
lint_off -rule SYMRSVDWORD -file "*rtl/uvl_pkg.sv" -match "*'abort'"

// Q-channel QACTIVE
// The block only ever requests quiesce, so the port's own wish to leave it
// starts nothing here.
lint_off -rule UNUSEDSIGNAL -file "*rtl/uvl_isol.sv" -match "*: 'q_active'"
