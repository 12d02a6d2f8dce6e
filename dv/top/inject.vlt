`verilator_config
// Flops the injection tests upset through VPI
public_flat_rw -module "uvl_*" -var "*_q*"
