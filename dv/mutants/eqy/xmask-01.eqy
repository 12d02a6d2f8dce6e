# xmask-01 against rtl/, run by scripts/mutant_run.sh in the mutant's folder
# where gold/ is rtl/ and rtl/ holds the mutant. The override entry register
# then loads zero every cycle, which is its reset value and never changes.

[gold]
read_slang gold/uvl_pkg.sv gold/uvl_xmask.sv --top uvl_xmask
prep -top uvl_xmask

[gate]
read_slang rtl/uvl_pkg.sv rtl/uvl_xmask.sv --top uvl_xmask
prep -top uvl_xmask

# One partition, so the induction sees every register of the unit
[partition *]
merge *

[strategy sby]
use sby
engine smtbmc
depth 5
