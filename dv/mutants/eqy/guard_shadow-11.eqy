# guard_shadow-11 against rtl/, run by scripts/mutant_run.sh in the mutant's
# folder where gold/ is rtl/ and rtl/ holds the mutant. The registered idle
# flag is 0 from reset to the first edge instead of 1. In that first cycle the
# copy shows no run, because its running flop resets to not running and only
# a START sets it at that edge, and the flag is read only together with the
# running flop or inside a run. The first edge loads the flag from run_active
# in both copies.
#
# The proof covers uvl_guard_shadow with every input free, leaves the flag
# unmatched and runs PDR after signal correspondence (scorr).

[gold]
read_slang gold/uvl_table_pkg.sv gold/uvl_pkg.sv gold/uvl_guard_clear.sv gold/uvl_guard_shadow.sv --top uvl_guard_shadow
prep -flatten -top uvl_guard_shadow
# Without source attributes and unused names, eqy_partition does not crash
setattr -unset src
opt_clean -purge

[gate]
read_slang rtl/uvl_table_pkg.sv rtl/uvl_pkg.sv rtl/uvl_guard_clear.sv rtl/uvl_guard_shadow.sv --top uvl_guard_shadow
prep -flatten -top uvl_guard_shadow
# Without source attributes and unused names, eqy_partition does not crash
setattr -unset src
opt_clean -purge

[match uvl_guard_shadow]
gold-nomatch *shadow_run_idle_q
gate-nomatch *shadow_run_idle_q

# One partition, so the proof sees every register of the unit
[partition *]
merge *

[strategy pdr]
use sby
engine abc scorr; pdr
