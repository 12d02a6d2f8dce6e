rtl/uvl_table_pkg.sv
rtl/uvl_pkg.sv
rtl/uvl_guard_compare.sv
rtl/uvl_guard_timer.sv
rtl/uvl_guard_watchdog.sv
rtl/uvl_guard_health.sv
rtl/uvl_guard_stimulus.sv
rtl/uvl_guard_stream.sv
rtl/uvl_guard_count.sv
rtl/uvl_guard_clear.sv
rtl/uvl_guard_rail.sv
rtl/uvl_guard_shadow.sv
rtl/uvl_guard_log.sv
rtl/uvl_guard_backstop.sv
rtl/uvl_guard.sv
rtl/check/uvl_guard_check.sv
rtl/check/uvl_guard_stimulus_check.sv
rtl/check/uvl_guard_stream_check.sv
rtl/check/uvl_guard_count_check.sv
rtl/check/uvl_cover_guard.sv
rtl/check/uvl_cover_health.sv
rtl/check/uvl_cover_backstop.sv
rtl/check/uvl_cover_count.sv
rtl/check/uvl_cover_stimulus.sv
dv/unit/guard/tb_guard.sv
