`verilator_config
// Flops the injection tests upset through VPI
public_flat_rw -module "uvl_*" -var "*_q*"
// The sequencer's status report to the register file, which the status
// tests force from outside without touching the sequencer's own state
public_flat_rw -module "uvl_seq" -var "seq_access_status"
forceable -module "uvl_seq" -var "seq_access_status"
// Guard log sites that the run-record tests hold from outside
public_flat_rw -module "uvl_guard" -var "guard_access_log"
forceable -module "uvl_guard" -var "guard_access_log"
forceable -module "uvl_guard_log" -var "log_logged_q"
forceable -module "uvl_guard_log" -var "log_ending_q"
forceable -module "uvl_guard_rail" -var "rail_cause_q"
forceable -module "uvl_guard_rail" -var "rail_error_q"
forceable -module "uvl_guard_log" -var "log_running_q"
forceable -module "uvl_guard_log" -var "log_record_q"
forceable -module "uvl_guard_shadow" -var "shadow_record_inv_q"
