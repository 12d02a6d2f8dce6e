# guard_stimulus-09 against rtl/, run by scripts/mutant_run.sh in the mutant's
# folder where gold/ is rtl/ and rtl/ holds the mutant. The registered record
# commit is 1 from reset to the first edge. No window start comes with it, so
# the selector and the share stay, the capture setting it loads is the reset
# value, and the reseed flag it sets one cycle later masks a ring step that
# no run makes that early. The wrapper (uvl_stimulus_env.sv) resets the unit
# in the first cycle and holds every sequencer and clock controller event low
# until the first run start, as a legal run does. The commit, the reseed flag
# and the signals they drive are left unmatched, and the proof runs PDR,
# after signal correspondence (scorr) has merged the register pairs that it
# proves equal from reset, as for guard_stimulus-07.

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
gold-nomatch *toggle_load_commit_q1
gold-nomatch *toggle_reseed_step_q1
gold-nomatch *toggle_selector_next
gold-nomatch *toggle_pattern_next
gold-nomatch *toggle_slot_step
gold-nomatch *toggle_step_count_q
gold-nomatch *toggle_held
gold-nomatch *toggle_expected
gold-nomatch *toggle_mismatch
gate-nomatch *toggle_load_commit_q1
gate-nomatch *toggle_reseed_step_q1
gate-nomatch *toggle_selector_next
gate-nomatch *toggle_pattern_next
gate-nomatch *toggle_slot_step
gate-nomatch *toggle_step_count_q
gate-nomatch *toggle_held
gate-nomatch *toggle_expected
gate-nomatch *toggle_mismatch

# One partition, so the proof sees every register of the unit
[partition *]
merge *

[strategy pdr]
use sby
engine abc scorr; pdr
