# guard_watchdog-01 against rtl/, run by scripts/mutant_run.sh in the mutant's
# folder where gold/ is rtl/ and rtl/ holds the mutant. The Q-channel wait flop
# differs only in the first cycle after reset, where the Q-channel timer then
# counts one cycle. uvl_isol resets its qch_wait and ready_wait flops with the
# same rst_n, so the waits are low at the first edge and the count returns to
# zero, and uvl_access_regs never holds WDOG_QCH at zero (reset value 4096, a
# write of zero is refused), so that one count cannot reach the limit. The
# progress and pulse timers are idle in that cycle.
#
# The proof covers uvl_guard_watchdog, whose only outputs are the expiry flags
# that the rest of the guard reads, so equal flags leave the guard equal. The
# wrapper gives it every input freely except three legal limits: qch_wait and
# ready_wait low in the first cycle after reset (bits 9 and 8 of isol_guard_t),
# the log's in-run flag low in that cycle too (its running flop resets with the
# same rst_n), and WDOG_QCH above zero (bits 63:48 of cfg_t). The wait flop,
# the Q-channel count and the nets they drive in that cycle are left
# unmatched. A differing count could last for any number of cycles in an
# unreachable state, so k-induction cannot bound it, and the proof runs PDR.

[gold]
read_slang gold/uvl_table_pkg.sv gold/uvl_pkg.sv gold/uvl_guard_timer.sv gold/uvl_guard_watchdog.sv --top uvl_guard_watchdog
# Legal inputs only
read_verilog -sv <<EOT
module uvl_watchdog_env (
input clk,
input rst_n,
input [124:0] access_unit_cfg,
input [11:0] seq_guard_events,
input [22:0] store_guard_status,
input [9:0] isol_guard_status,
input [4:0] occ_guard_events,
input log_run_start,
input log_in_run,
input log_exit_run_q,
input log_stop_q,
input count_flush_seen_q,
output [7:0] watchdog_expired
);
reg started_q;
always @(posedge clk or negedge rst_n)
if (!rst_n) started_q <= 1'b0;
else started_q <= 1'b1;
wire [15:0] wdog_qch = access_unit_cfg[63:48];
wire [124:0] cfg_legal = {access_unit_cfg[124:64], wdog_qch == 16'd0 ? 16'd1 : wdog_qch, access_unit_cfg[47:0]};
wire [9:0] isol_status_legal = {isol_guard_status[9:8] & {2{started_q}}, isol_guard_status[7:0]};
uvl_guard_watchdog u_watchdog (
.clk(clk),
.rst_n(rst_n),
.access_unit_cfg(cfg_legal),
.seq_guard_events(seq_guard_events),
.store_guard_status(store_guard_status),
.isol_guard_status(isol_status_legal),
.occ_guard_events(occ_guard_events),
.log_run_start(log_run_start),
.log_in_run(log_in_run & started_q),
.log_exit_run_q(log_exit_run_q),
.log_stop_q(log_stop_q),
.count_flush_seen_q(count_flush_seen_q),
.watchdog_qch_expired_q(watchdog_expired[0]),
.watchdog_otp_expired_q(watchdog_expired[1]),
.watchdog_ack_expired_q(watchdog_expired[2]),
.watchdog_progress_expired_q(watchdog_expired[3]),
.watchdog_qch_expired_inv_q(watchdog_expired[4]),
.watchdog_otp_expired_inv_q(watchdog_expired[5]),
.watchdog_ack_expired_inv_q(watchdog_expired[6]),
.watchdog_progress_expired_inv_q(watchdog_expired[7])
);
endmodule
EOT
prep -flatten -top uvl_watchdog_env
# Without source attributes and unused names, eqy_partition does not crash
setattr -unset src
opt_clean -purge

[gate]
read_slang rtl/uvl_table_pkg.sv rtl/uvl_pkg.sv rtl/uvl_guard_timer.sv rtl/uvl_guard_watchdog.sv --top uvl_guard_watchdog
# Legal inputs only
read_verilog -sv <<EOT
module uvl_watchdog_env (
input clk,
input rst_n,
input [124:0] access_unit_cfg,
input [11:0] seq_guard_events,
input [22:0] store_guard_status,
input [9:0] isol_guard_status,
input [4:0] occ_guard_events,
input log_run_start,
input log_in_run,
input log_exit_run_q,
input log_stop_q,
input count_flush_seen_q,
output [7:0] watchdog_expired
);
reg started_q;
always @(posedge clk or negedge rst_n)
if (!rst_n) started_q <= 1'b0;
else started_q <= 1'b1;
wire [15:0] wdog_qch = access_unit_cfg[63:48];
wire [124:0] cfg_legal = {access_unit_cfg[124:64], wdog_qch == 16'd0 ? 16'd1 : wdog_qch, access_unit_cfg[47:0]};
wire [9:0] isol_status_legal = {isol_guard_status[9:8] & {2{started_q}}, isol_guard_status[7:0]};
uvl_guard_watchdog u_watchdog (
.clk(clk),
.rst_n(rst_n),
.access_unit_cfg(cfg_legal),
.seq_guard_events(seq_guard_events),
.store_guard_status(store_guard_status),
.isol_guard_status(isol_status_legal),
.occ_guard_events(occ_guard_events),
.log_run_start(log_run_start),
.log_in_run(log_in_run & started_q),
.log_exit_run_q(log_exit_run_q),
.log_stop_q(log_stop_q),
.count_flush_seen_q(count_flush_seen_q),
.watchdog_qch_expired_q(watchdog_expired[0]),
.watchdog_otp_expired_q(watchdog_expired[1]),
.watchdog_ack_expired_q(watchdog_expired[2]),
.watchdog_progress_expired_q(watchdog_expired[3]),
.watchdog_qch_expired_inv_q(watchdog_expired[4]),
.watchdog_otp_expired_inv_q(watchdog_expired[5]),
.watchdog_ack_expired_inv_q(watchdog_expired[6]),
.watchdog_progress_expired_inv_q(watchdog_expired[7])
);
endmodule
EOT
prep -flatten -top uvl_watchdog_env
# Without source attributes and unused names, eqy_partition does not crash
setattr -unset src
opt_clean -purge

[match uvl_watchdog_env]
gold-nomatch *watchdog_qch_wait_q
gold-nomatch *watchdog_qch_timed
gold-nomatch *watchdog_progress_hold
gold-nomatch *u_timer_qch.timer_wait
gold-nomatch *u_timer_qch.timer_count_q
gold-nomatch *u_timer_qch.timer_counting
gold-nomatch *u_timer_qch.timer_at_limit
gold-nomatch *u_timer_progress.timer_hold
gold-nomatch *u_timer_pulse.timer_hold
gate-nomatch *watchdog_qch_wait_q
gate-nomatch *watchdog_qch_timed
gate-nomatch *watchdog_progress_hold
gate-nomatch *u_timer_qch.timer_wait
gate-nomatch *u_timer_qch.timer_count_q
gate-nomatch *u_timer_qch.timer_counting
gate-nomatch *u_timer_qch.timer_at_limit
gate-nomatch *u_timer_progress.timer_hold
gate-nomatch *u_timer_pulse.timer_hold

# One partition, so the proof sees every register of the unit
[partition *]
merge *

[strategy pdr]
use sby
engine abc pdr
