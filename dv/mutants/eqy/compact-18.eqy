# compact-18 against rtl/, run by scripts/mutant_run.sh in the mutant's folder
# where gold/ is rtl/ and rtl/ holds the mutant. Both sync words have four
# ones (0xA5 and 0x5A), so their parity bits are the same constant and the
# swapped select loads the same value.
#
# The unit's 306 partitions run Yosys's own SAT induction at depth 5 rather
# than one SymbiYosys run each, which spends most of its time starting up.

[gold]
read_slang gold/uvl_table_pkg.sv gold/uvl_pkg.sv gold/uvl_compact.sv --top uvl_compact
prep -top uvl_compact

[gate]
read_slang rtl/uvl_table_pkg.sv rtl/uvl_pkg.sv rtl/uvl_compact.sv --top uvl_compact
prep -top uvl_compact

[strategy sat]
use sat
depth 5
