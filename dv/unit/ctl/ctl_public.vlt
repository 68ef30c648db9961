`verilator_config
// the ring ECC test flips stored bits in the behavioural macro contents
public_flat_rw -module "gn_sram_1rw" -var "mem"
