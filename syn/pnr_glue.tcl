# uvl_top with every layout unit as a black box, for the joined timing

set top_list $::env(TOP_F)
set glue_file $::env(GLUE_V)

set blackbox_args {}
foreach unit $::env(PNR_UNITS) {
  lappend blackbox_args --blackboxed-module $unit
}
yosys read_slang -U SYNTHESIS --keep-hierarchy --ignore-assertions -f $top_list --top uvl_top \
  {*}$blackbox_args
yosys hierarchy -check -top uvl_top

# Any logic left outside the units would go untimed, so we refuse it
yosys select -assert-none uvl_top/t:* uvl_top/t:uvl_* %d
yosys write_verilog -noattr -noexpr $glue_file
