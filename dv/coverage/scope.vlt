`verilator_config

// Testbenches and assertion checkers
// Only the shipped RTL and the cover checkers are reported, so the line and
// branch points of the rest are left out of the builds. User cover points stay.
coverage_off -file "dv/*"
coverage_off -file "rtl/check/uvl_*_check.sv"
