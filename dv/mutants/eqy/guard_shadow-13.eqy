# guard_shadow-13 against rtl/, run by scripts/mutant_run.sh in the mutant's
# folder where gold/ is rtl/ and rtl/ holds the mutant. The complemented
# run-seen flag resets to seen instead of not seen. It is read only in the
# copy's run end, which needs the copy in a run, and the START that begins
# the first run sets the flag to not seen in both copies.
#
# The proof covers uvl_guard_shadow with every input free, leaves the flag
# unmatched and runs PDR after signal correspondence (scorr), because the
# difference lasts until the first START.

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
gold-nomatch *shadow_run_seen_inv_q
gate-nomatch *shadow_run_seen_inv_q

# One partition, so the proof sees every register of the unit
[partition *]
merge *

[strategy pdr]
use sby
engine abc scorr; pdr
