# occ-01 against rtl/, run by scripts/mutant_run.sh in the mutant's folder
# where gold/ is rtl/ and rtl/ holds the mutant. The extra offset past the
# last B pulse has the other parity, so it never selects a B pulse.

[gold]
# Clock gate as its latch model
read_slang -U SYNTHESIS gold/uvl_table_pkg.sv gold/uvl_pkg.sv gold/wrap/uvl_clock_gate.sv gold/wrap/uvl_sync.sv gold/wrap/uvl_reset_sync.sv gold/uvl_occ.sv --top uvl_occ
prep -top uvl_occ

[gate]
# Clock gate as its latch model
read_slang -U SYNTHESIS rtl/uvl_table_pkg.sv rtl/uvl_pkg.sv rtl/wrap/uvl_clock_gate.sv rtl/wrap/uvl_sync.sv rtl/wrap/uvl_reset_sync.sv rtl/uvl_occ.sv --top uvl_occ
prep -top uvl_occ

# One partition, so the induction sees every register of the unit
[partition *]
merge *

[strategy sby]
use sby
engine smtbmc
depth 5
