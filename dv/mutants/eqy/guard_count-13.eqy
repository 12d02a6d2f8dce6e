# guard_count-13 against rtl/, run by scripts/mutant_run.sh in the mutant's folder
# where gold/ is rtl/ and rtl/ holds the mutant. The registered next-slot flag is 1 from reset to the first edge instead of 0. It is read only with an injection two cycles old in a run, and the first edge loads it from the count in both designs.
#
# The proof covers uvl_guard_count with its stream checks and stimulus copy,
# every input free, leaves the flag unmatched and runs PDR after signal
# correspondence (scorr).

[gold]
read_slang gold/uvl_table_pkg.sv gold/uvl_pkg.sv gold/uvl_guard_stimulus.sv gold/uvl_guard_stream.sv gold/uvl_guard_count.sv --top uvl_guard_count
prep -flatten -top uvl_guard_count
# Without source attributes and unused names, eqy_partition does not crash
setattr -unset src
opt_clean -purge

[gate]
read_slang rtl/uvl_table_pkg.sv rtl/uvl_pkg.sv rtl/uvl_guard_stimulus.sv rtl/uvl_guard_stream.sv rtl/uvl_guard_count.sv --top uvl_guard_count
prep -flatten -top uvl_guard_count
# Without source attributes and unused names, eqy_partition does not crash
setattr -unset src
opt_clean -purge

[match uvl_guard_count]
gold-nomatch *count_stream_next_det_q
gate-nomatch *count_stream_next_det_q

# One partition, so the proof sees every register of the unit
[partition *]
merge *

[strategy pdr]
use sby
engine abc scorr; pdr
