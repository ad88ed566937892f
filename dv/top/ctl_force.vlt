`verilator_config
// ============================================================================
// ctl_force.vlt : pkd_ctrl inputs forced by the interrupt and sequencer tests
// ============================================================================

// pkd_ctrl keeps input ports of its own, so a forced input changes what
// pkd_ctrl sees and leaves the driving unit and its checker alone.
no_inline -module "pkd_ctrl"

public_flat_rw -module "pkd_ctrl" -var "tim_lock"
public_flat_rw -module "pkd_ctrl" -var "agc_settled"
public_flat_rw -module "pkd_ctrl" -var "eq_converged"
public_flat_rw -module "pkd_ctrl" -var "sing_restart"
public_flat_rw -module "pkd_ctrl" -var "freq_acq_done"
public_flat_rw -module "pkd_ctrl" -var "alias_valid"
public_flat_rw -module "pkd_ctrl" -var "alias_false"
public_flat_rw -module "pkd_ctrl" -var "alias_down"
public_flat_rw -module "pkd_ctrl" -var "sf_sent"
public_flat_rw -module "pkd_ctrl" -var "pilot_slip"
public_flat_rw -module "pkd_ctrl" -var "sync_state"
public_flat_rw -module "pkd_ctrl" -var "sync_xy_offset"
public_flat_rw -module "pkd_ctrl" -var "store_loss"
public_flat_rw -module "pkd_ctrl" -var "eq_valid"
public_flat_rw -module "pkd_ctrl" -var "eq_lane_valid"
forceable -module "pkd_ctrl" -var "tim_lock"
forceable -module "pkd_ctrl" -var "agc_settled"
forceable -module "pkd_ctrl" -var "eq_converged"
forceable -module "pkd_ctrl" -var "sing_restart"
forceable -module "pkd_ctrl" -var "freq_acq_done"
forceable -module "pkd_ctrl" -var "alias_valid"
forceable -module "pkd_ctrl" -var "alias_false"
forceable -module "pkd_ctrl" -var "alias_down"
forceable -module "pkd_ctrl" -var "sf_sent"
forceable -module "pkd_ctrl" -var "pilot_slip"
forceable -module "pkd_ctrl" -var "sync_state"
forceable -module "pkd_ctrl" -var "sync_xy_offset"
forceable -module "pkd_ctrl" -var "store_loss"
forceable -module "pkd_ctrl" -var "eq_valid"
forceable -module "pkd_ctrl" -var "eq_lane_valid"

// Counters loaded near the top by the saturation test
public_flat_rw -module "pkd_ctrl_counters" -var "*_count_reg"
