`verilator_config
// testbenches inject bit errors into the behavioural macro contents
public_flat_rw -module "gn_sram_1rw" -var "mem"
// the scrub queue test reads the queue state
public_flat_rd -module "gn_bankbuf" -var "slot_valid_q"
