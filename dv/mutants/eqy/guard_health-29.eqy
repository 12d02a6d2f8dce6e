# guard_health-29 against rtl/, run by scripts/mutant_run.sh in the mutant's
# folder where gold/ is rtl/ and rtl/ holds the mutant. The idle count wraps
# from GUARD_IDLE_CYCLES - 1 to 0 instead of holding there. The two counts
# differ only after they have both reached the last value in the same cycle,
# which sets the idle error in both copies, and the error holds until rst_n.
# The count and the idle term are read by nothing else.
#
# The proof covers uvl_guard_health with every input free, leaves the count
# and the bad-idle term unmatched and runs PDR after signal correspondence
# (scorr), because the difference can last any number of cycles.

[gold]
read_slang gold/uvl_table_pkg.sv gold/uvl_pkg.sv gold/uvl_guard_health.sv --top uvl_guard_health
prep -flatten -top uvl_guard_health
# Without source attributes and unused names, eqy_partition does not crash
setattr -unset src
opt_clean -purge

[gate]
read_slang rtl/uvl_table_pkg.sv rtl/uvl_pkg.sv rtl/uvl_guard_health.sv --top uvl_guard_health
prep -flatten -top uvl_guard_health
# Without source attributes and unused names, eqy_partition does not crash
setattr -unset src
opt_clean -purge

[match uvl_guard_health]
gold-nomatch *health_idle_count_q
gold-nomatch *health_idle_bad
gate-nomatch *health_idle_count_q
gate-nomatch *health_idle_bad

# One partition, so the proof sees every register of the unit
[partition *]
merge *

[strategy pdr]
use sby
engine abc scorr; pdr
