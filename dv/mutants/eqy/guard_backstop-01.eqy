# guard_backstop-01 against rtl/, run by scripts/mutant_run.sh in the mutant's
# folder where gold/ is rtl/ and rtl/ holds the mutant. The exit flag differs
# only from reset to the first START, which clears it. It is read only
# together with the accepted flag, which is set only in a run, and the log's
# in-run flag needs its running flop, which resets with the same rst_n and is
# set only by START. So the flag's reset value never reaches a guard output.
#
# The proof covers uvl_guard_backstop, whose outputs are the forced safe state,
# the arm that masks LOG_CLEAR and the run lock. The wrapper gives it every
# input freely, except that the in-run flag stays low until the first START
# after reset. The exit flag is left unmatched. The difference lasts for any
# number of cycles before START, so k-induction cannot bound it, and the proof
# runs PDR.

[gold]
read_slang gold/uvl_table_pkg.sv gold/uvl_pkg.sv gold/uvl_guard_backstop.sv --top uvl_guard_backstop
# Legal inputs only
read_verilog -sv <<EOT
module uvl_backstop_env (
input clk,
input rst_n,
input [9:0] isol_guard_status,
input log_run_start,
input log_running,
input log_run_end,
input log_exit_run_q,
input log_qch_timeout_q,
output backstop_armed,
output backstop_run_lock_q,
output [1:0] guard_isol_force
);
reg started_q;
always @(posedge clk or negedge rst_n)
if (!rst_n) started_q <= 1'b0;
else if (log_run_start) started_q <= 1'b1;
uvl_guard_backstop u_backstop (
.clk(clk),
.rst_n(rst_n),
.isol_guard_status(isol_guard_status),
.log_run_start(log_run_start),
.log_in_run(log_running & started_q),
.log_run_end(log_run_end),
.log_exit_run_q(log_exit_run_q),
.log_qch_timeout_q(log_qch_timeout_q),
.backstop_armed(backstop_armed),
.backstop_run_lock_q(backstop_run_lock_q),
.guard_isol_force(guard_isol_force)
);
endmodule
EOT
prep -flatten -top uvl_backstop_env
# Without source attributes and unused names, eqy_partition does not crash
setattr -unset src
opt_clean -purge

[gate]
read_slang rtl/uvl_table_pkg.sv rtl/uvl_pkg.sv rtl/uvl_guard_backstop.sv --top uvl_guard_backstop
# Legal inputs only
read_verilog -sv <<EOT
module uvl_backstop_env (
input clk,
input rst_n,
input [9:0] isol_guard_status,
input log_run_start,
input log_running,
input log_run_end,
input log_exit_run_q,
input log_qch_timeout_q,
output backstop_armed,
output backstop_run_lock_q,
output [1:0] guard_isol_force
);
reg started_q;
always @(posedge clk or negedge rst_n)
if (!rst_n) started_q <= 1'b0;
else if (log_run_start) started_q <= 1'b1;
uvl_guard_backstop u_backstop (
.clk(clk),
.rst_n(rst_n),
.isol_guard_status(isol_guard_status),
.log_run_start(log_run_start),
.log_in_run(log_running & started_q),
.log_run_end(log_run_end),
.log_exit_run_q(log_exit_run_q),
.log_qch_timeout_q(log_qch_timeout_q),
.backstop_armed(backstop_armed),
.backstop_run_lock_q(backstop_run_lock_q),
.guard_isol_force(guard_isol_force)
);
endmodule
EOT
prep -flatten -top uvl_backstop_env
# Without source attributes and unused names, eqy_partition does not crash
setattr -unset src
opt_clean -purge

[match uvl_backstop_env]
gold-nomatch *backstop_exit_seen_q
gate-nomatch *backstop_exit_seen_q

# One partition, so the proof sees every register of the unit
[partition *]
merge *

[strategy pdr]
use sby
engine abc pdr
