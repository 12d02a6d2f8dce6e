`verilator_config

// Reset terms in checker disable iff clauses
// The linter counts the disable iff of a bound checker as a synchronous use of
// the reset, so every asynchronous reset that a checker watches is reported.
// The waiver matches reset names only, so mixed use of any other net is still
// caught.
lint_off -rule SYNCASYNCNET -file "*" -match "*: '*rst_n'"
lint_off -rule SYNCASYNCNET -file "*" -match "*: '*rst_b_n'"
