# guard_shadow-14 against rtl/, run by scripts/mutant_run.sh in the mutant's
# folder where gold/ is rtl/ and rtl/ holds the mutant. The complemented
# ending flop resets to ending instead of not ending, which returns the copy's
# run tracking to idle at the first edge, where it already is. The record
# reads the flop only after a START, and a START at the first edge takes
# priority in both copies.
#
# The proof covers uvl_guard_shadow with every input free, leaves the flop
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
gold-nomatch *shadow_ending_inv_q
gate-nomatch *shadow_ending_inv_q

# One partition, so the proof sees every register of the unit
[partition *]
merge *

[strategy pdr]
use sby
engine abc scorr; pdr
