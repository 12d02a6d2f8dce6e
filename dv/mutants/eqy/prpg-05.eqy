# prpg-05 against rtl/, run by scripts/mutant_run.sh in the mutant's folder
# where gold/ is rtl/ and rtl/ holds the mutant. The extra pass of the loop
# writes chain input 512, which is past the end of the register, and a write
# out of range changes nothing.

[gold]
read_slang gold/uvl_table_pkg.sv gold/uvl_pkg.sv gold/uvl_prpg.sv --top uvl_prpg
prep -top uvl_prpg

[gate]
read_slang rtl/uvl_table_pkg.sv rtl/uvl_pkg.sv rtl/uvl_prpg.sv --top uvl_prpg
prep -top uvl_prpg

# One partition, so the proof runs once rather than once per chain input
[partition *]
merge *

# PDR rather than smtbmc at depth 5, because the base case alone takes the
# solver over ten minutes on all 512 chain inputs. PDR proves the equivalence
# for every depth, and signal correspondence (scorr) in front of it halves its
# time by merging the register pairs that it proves equal from reset.
[strategy pdr]
use sby
engine abc scorr; pdr
