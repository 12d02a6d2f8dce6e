# guard_stimulus-07 against rtl/, run by scripts/mutant_run.sh in the mutant's
# folder where gold/ is rtl/ and rtl/ holds the mutant. The registered step
# is 1 from reset to the first edge, which adds one to the step count. The
# count is read only while the load-window flag is set, and the window start
# that sets the flag clears the count. The wrapper (uvl_stimulus_env.sv)
# resets the unit in the first cycle and holds every sequencer and clock
# controller event low until the first run start, as a legal run does. The
# step, the count and the signals they drive are left unmatched, and the
# proof runs PDR because the difference can last any number of cycles.
# ABC first merges every register pair that signal correspondence (scorr)
# proves equal from reset, which leaves 74 of the 329 registers to PDR and
# cuts the proof from about nine minutes to seconds.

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
gold-nomatch *toggle_step_q1
gold-nomatch *toggle_step_count_q
gold-nomatch *toggle_slot_step
gold-nomatch *toggle_held
gold-nomatch *toggle_expected
gold-nomatch *toggle_mismatch
gate-nomatch *toggle_step_q1
gate-nomatch *toggle_step_count_q
gate-nomatch *toggle_slot_step
gate-nomatch *toggle_held
gate-nomatch *toggle_expected
gate-nomatch *toggle_mismatch

# One partition, so the proof sees every register of the unit
[partition *]
merge *

[strategy pdr]
use sby
engine abc scorr; pdr
