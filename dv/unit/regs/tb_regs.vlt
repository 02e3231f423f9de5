`verilator_config
// the saturation test preloads the running counters near their limit
public_flat_rw -module "ok_regs_status" -var "counter"
