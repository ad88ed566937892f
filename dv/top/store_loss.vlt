`verilator_config
// ============================================================================
// store_loss.vlt : store and counter signals forced by the loss test
// ============================================================================
public_flat_rw -module "pkd_sym_store" -var "row_count"
public_flat_rw -module "pkd_sym_store" -var "pack_valid"
public_flat_rw -module "pkd_sym_store" -var "leave"
public_flat_rw -module "pkd_sym_store" -var "drop_order"
public_flat_rw -module "pkd_sym_store" -var "cand0_newer"
public_flat_rw -module "pkd_sym_store" -var "store_full"
public_flat_rw -module "pkd_sym_store" -var "row_unread"
public_flat_rw -module "pkd_ctrl_counters" -var "loss_count_reg"
forceable -module "pkd_sym_store" -var "cand0_newer"
forceable -module "pkd_sym_store" -var "store_full"
forceable -module "pkd_sym_store" -var "row_unread"
