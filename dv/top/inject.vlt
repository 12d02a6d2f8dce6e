`verilator_config
// Flops the injection tests upset through VPI
public_flat_rw -module "uvl_*" -var "*_q*"
// The sequencer's status report to the register file, which the status
// tests force from outside without touching the sequencer's own state
public_flat_rw -module "uvl_seq" -var "seq_access_status"
forceable -module "uvl_seq" -var "seq_access_status"
