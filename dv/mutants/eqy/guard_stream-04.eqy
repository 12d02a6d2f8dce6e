# guard_stream-04 against rtl/, run by scripts/mutant_run.sh in the mutant's folder
# where gold/ is rtl/ and rtl/ holds the mutant. The last-word flag is 1 from reset instead of 0. It is read only by the end-of-window check, which needs our registered end flag, 0 from reset and raised only in a run after a record commit, and every record commit clears the last-word flag in both designs.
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
gold-nomatch *stream_last_seen_q
gate-nomatch *stream_last_seen_q

# One partition, so the proof sees every register of the unit
[partition *]
merge *

[strategy pdr]
use sby
engine abc scorr; pdr
