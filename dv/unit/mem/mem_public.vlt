`verilator_config
// testbenches inject bit errors into the behavioural macro contents
public_flat_rw -module "gn_sram_1rw" -var "mem"
