# store_stream-01 against rtl/, run by scripts/mutant_run.sh in the mutant's
# folder where gold/ is rtl/ and rtl/ holds the mutant. The walk's done flag
# is 1 from reset instead of 0. The walk is enabled only while the store
# fetches or holds records, which it reaches from idle only through a start,
# and the start loads the flag with the stop command, 0, in both designs.
#
# The proof covers uvl_store with every input free, leaves the flag
# unmatched and runs PDR after signal correspondence (scorr).

[gold]
read_slang gold/uvl_table_pkg.sv gold/uvl_pkg.sv gold/uvl_store_secded.sv gold/uvl_store_read.sv gold/uvl_store_table.sv gold/uvl_store_topup.sv gold/uvl_store_stream.sv gold/uvl_store.sv --top uvl_store
prep -flatten -top uvl_store
# Without source attributes and unused names, eqy_partition does not crash
setattr -unset src
opt_clean -purge

[gate]
read_slang rtl/uvl_table_pkg.sv rtl/uvl_pkg.sv rtl/uvl_store_secded.sv rtl/uvl_store_read.sv rtl/uvl_store_table.sv rtl/uvl_store_topup.sv rtl/uvl_store_stream.sv rtl/uvl_store.sv --top uvl_store
prep -flatten -top uvl_store
# Without source attributes and unused names, eqy_partition does not crash
setattr -unset src
opt_clean -purge

[match uvl_store]
gold-nomatch *walk_done_q
gate-nomatch *walk_done_q

# One partition, so the proof sees every register of the unit
[partition *]
merge *

[strategy pdr]
use sby
engine abc scorr; pdr
