# guard_stimulus-08 against rtl/, run by scripts/mutant_run.sh in the mutant's
# folder where gold/ is rtl/ and rtl/ holds the mutant. The registered window
# start is 1 from reset to the first edge, which moves the pattern count and
# may set the load-window flag before any run. The flag and the selector are
# read only at a ring step, no step comes before a run starts, and the run
# start resets them. The wrapper (uvl_stimulus_env.sv) resets the unit in the
# first cycle and holds every sequencer and clock controller event low until
# the first run start, as a legal run does. The low-toggle state is left
# unmatched, and the proof runs PDR because the difference can last any
# number of cycles.

[gold]
read_slang gold/uvl_table_pkg.sv gold/uvl_pkg.sv gold/uvl_guard_stimulus.sv dv/mutants/eqy/uvl_stimulus_env.sv --top uvl_stimulus_env
prep -flatten -top uvl_stimulus_env
# Without source attributes and unused names, eqy_partition does not crash
setattr -unset src
opt_clean -purge

[gate]
read_slang rtl/uvl_table_pkg.sv rtl/uvl_pkg.sv rtl/uvl_guard_stimulus.sv dv/mutants/eqy/uvl_stimulus_env.sv --top uvl_stimulus_env
prep -flatten -top uvl_stimulus_env
# Without source attributes and unused names, eqy_partition does not crash
setattr -unset src
opt_clean -purge

[match uvl_stimulus_env]
gold-nomatch *toggle_window_start_q1
gold-nomatch *toggle_selector_inv_q
gold-nomatch *toggle_selector
gold-nomatch *toggle_selector_next
gold-nomatch *toggle_pattern_q
gold-nomatch *toggle_pattern_next
gold-nomatch *toggle_load_window_q
gold-nomatch *toggle_step_count_q
gold-nomatch *toggle_selection
gold-nomatch *toggle_selection_inv_q
gold-nomatch *toggle_held
gold-nomatch *toggle_expected
gold-nomatch *toggle_mismatch
gate-nomatch *toggle_window_start_q1
gate-nomatch *toggle_selector_inv_q
gate-nomatch *toggle_selector
gate-nomatch *toggle_selector_next
gate-nomatch *toggle_pattern_q
gate-nomatch *toggle_pattern_next
gate-nomatch *toggle_load_window_q
gate-nomatch *toggle_step_count_q
gate-nomatch *toggle_selection
gate-nomatch *toggle_selection_inv_q
gate-nomatch *toggle_held
gate-nomatch *toggle_expected
gate-nomatch *toggle_mismatch

# One partition, so the proof sees every register of the unit
[partition *]
merge *

[strategy pdr]
use sby
engine abc pdr
