`verilator_config
// the ring ECC tests flip stored bits in the behavioural macro contents
public_flat_rw -module "gn_sram_1rw" -var "mem"
// the wrap tests preset the sequence counter
public_flat_rw -module "gn_cmd" -var "seq_q"
// the error log test times an ERR_POP against a record push
public_flat_rd -module "gn_cmd" -var "log_push"
public_flat_rd -module "gn_ctl" -var "error"
public_flat_rd -module "gn_ctl" -var "err_pop"
// the coalescing timer test times COMPLETION against the retire strobe
public_flat_rd -module "gn_ctl" -var "retire"
public_flat_rd -module "gn_ctl" -var "irq_status"
