# guard_log-13 against rtl/, run by scripts/mutant_run.sh in the mutant's
# folder where gold/ is rtl/ and rtl/ holds the mutant. The record's start
# flag stays 1 at the edge that sets the record instead of falling. That edge
# is the one at which the ending flop falls, and the ending flop rises again
# only at the end of a later run, whose START sets the flag in both copies.
# So the two flags differ only while the ending flop is low, and the record
# never differs.
#
# The proof covers uvl_guard_log with every input free, and leaves the start
# flag unmatched. The difference lasts until the next START, so the proof
# runs PDR, after signal correspondence (scorr) has merged the register pairs
# that it proves equal from reset.

[gold]
read_slang gold/uvl_table_pkg.sv gold/uvl_pkg.sv gold/uvl_guard_rail.sv gold/uvl_guard_clear.sv gold/uvl_guard_log.sv --top uvl_guard_log
prep -flatten -top uvl_guard_log
# Without source attributes and unused names, eqy_partition does not crash
setattr -unset src
opt_clean -purge

[gate]
read_slang rtl/uvl_table_pkg.sv rtl/uvl_pkg.sv rtl/uvl_guard_rail.sv rtl/uvl_guard_clear.sv rtl/uvl_guard_log.sv --top uvl_guard_log
prep -flatten -top uvl_guard_log
# Without source attributes and unused names, eqy_partition does not crash
setattr -unset src
opt_clean -purge

[match uvl_guard_log]
gold-nomatch *log_record_start_q
gate-nomatch *log_record_start_q

# One partition, so the proof sees every register of the unit
[partition *]
merge *

[strategy pdr]
use sby
engine abc scorr; pdr
