# guard_stream-02 against rtl/, run by scripts/mutant_run.sh in the mutant's folder
# where gold/ is rtl/ and rtl/ holds the mutant. The injection flag is 1 from reset to the first run start instead of 0. It is read only together with our registered deterministic-shift flag, which is 0 from reset and rises only in a run, after the run start that clears the injection flag in both designs.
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
gold-nomatch *stream_pending_q
gate-nomatch *stream_pending_q

# One partition, so the proof sees every register of the unit
[partition *]
merge *

[strategy pdr]
use sby
engine abc scorr; pdr
