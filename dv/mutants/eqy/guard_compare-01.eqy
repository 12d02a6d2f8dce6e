# guard_compare-01 against rtl/, run by scripts/mutant_run.sh in the mutant's
# folder where gold/ is rtl/ and rtl/ holds the mutant. The rail B flop loads
# in every cycle, and the log and the second copy read it only with their
# compare valid, which is low in the first cycle after reset, so its reset
# value never reaches a guard output. The rail and the valid stage are left
# unmatched for that reason.
#
# The rail flop reloads at the first edge, so induction at depth 2 already
# holds. The proof runs it with Yosys's own SAT solver, which takes about a
# fifth of the time of smtbmc at depth 5 on the flattened guard.

[gold]
read_slang gold/uvl_table_pkg.sv gold/uvl_pkg.sv gold/uvl_guard_compare.sv gold/uvl_guard_timer.sv gold/uvl_guard_watchdog.sv gold/uvl_guard_health.sv gold/uvl_guard_stream.sv gold/uvl_guard_count.sv gold/uvl_guard_stimulus.sv gold/uvl_guard_clear.sv gold/uvl_guard_rail.sv gold/uvl_guard_shadow.sv gold/uvl_guard_log.sv gold/uvl_guard_backstop.sv gold/uvl_guard.sv --top uvl_guard
prep -flatten -top uvl_guard

[gate]
read_slang rtl/uvl_table_pkg.sv rtl/uvl_pkg.sv rtl/uvl_guard_compare.sv rtl/uvl_guard_timer.sv rtl/uvl_guard_watchdog.sv rtl/uvl_guard_health.sv rtl/uvl_guard_stream.sv rtl/uvl_guard_count.sv rtl/uvl_guard_stimulus.sv rtl/uvl_guard_clear.sv rtl/uvl_guard_rail.sv rtl/uvl_guard_shadow.sv rtl/uvl_guard_log.sv rtl/uvl_guard_backstop.sv rtl/uvl_guard.sv --top uvl_guard
prep -flatten -top uvl_guard

[match uvl_guard]
gold-nomatch *compare_rail_b_fail_q2
gold-nomatch *compare_valid_q2
gold-nomatch *path_b_fail
gate-nomatch *compare_rail_b_fail_q2
gate-nomatch *compare_valid_q2
gate-nomatch *path_b_fail

# One partition, so the induction sees every register of the unit
[partition *]
merge *

[strategy sat]
use sat
depth 2
