// ============================================================================
// pkd_ctrl.v : registers, settings banks, commit and sequencer
// ============================================================================
`include "pkd_defines.vh"

module pkd_ctrl #(
    parameter LANES = 16
) (
    input wire clk,
    input wire aresetn,
    input wire presetn,

    // APB4 slave
    input  wire                       psel,
    input  wire                       penable,
    input  wire                       pwrite,
    input  wire [`PKD_APB_ADDR_W-1:0] paddr,
    input  wire [`PKD_APB_DATA_W-1:0] pwdata,
    input  wire [                3:0] pstrb,
    input  wire [                2:0] pprot,
    output wire [`PKD_APB_DATA_W-1:0] prdata,
    output wire                       pready,
    output wire                       pslverr,
    output wire                       irq,

    // Settings banks and commit
    output wire [`PKD_CFG_W-1:0] cfg_bank0,
    output wire [`PKD_CFG_W-1:0] cfg_bank1,
    output wire                  active_epoch,
    output wire                  commit_pending,
    output wire                  commit_start,
    output wire                  commit_bank,
    input  wire                  epoch_flip,
    input  wire                  out_epoch,
    input  wire                  gains_busy,

    // Live controls
    output wire [ 2:0] cond_enable,
    output wire [ 3:0] cond_dc_shift,
    output wire [ 3:0] cond_iq_shift,
    output wire [ 3:0] cond_agc_shift,
    output wire [ 9:0] cond_agc_target,
    output wire [23:0] tim_step,
    output wire        sync_enable,
    output wire [15:0] sync_threshold,
    output wire [ 4:0] sync_confirm,
    output wire [ 3:0] sync_miss_limit,
    output wire [15:0] freq_step,
    output wire [23:0] n0_default,

    // Timing loop
    output wire        tim_enable,
    output wire [ 4:0] tim_kp_shift,
    output wire [ 4:0] tim_ki_shift,
    input  wire        tim_lock,
    input  wire [15:0] tim_integral,

    // Input conditioning status
    input  wire        agc_settled,
    input  wire [ 2:0] cond_gear,

    // Tap window and row requests
    output wire [ 7:0] tap_addr,
    output wire [31:0] tap_wdata,
    output wire        tap_write,
    input  wire [31:0] tap_rdata,
    output wire        row_shift,
    output wire [ 3:0] row_shift_symbols,
    output wire        row_reload,
    output wire        bank_reset,

    // Equalizer adaptation
    output wire [ `PKD_EQ_CTRL_W-1:0] eq_ctrl,
    output wire [ `PKD_EQ_STEP_W-1:0] eq_step,
    output wire [`PKD_EQ_BLOCK_W-1:0] eq_block,
    output wire [ `PKD_EQ_SING_W-1:0] eq_sing,
    output wire [                4:0] eq_dd_track,
    output wire [                5:0] eq_dd_ref_scale,
    output wire [                7:0] eq_dd_settle,
    input  wire [               31:0] eq_status,
    output wire [ `PKD_EQ_CONV_W-1:0] eq_conv,
    input  wire [               31:0] eq_conv_status,
    input  wire                       eq_converged,

    // Frame sync and output status
    input wire [           1:0] sync_state,
    input wire [           1:0] sync_hypothesis,
    input wire [           3:0] sync_xy_offset,
    input wire                  sync_lof,
    input wire [`PKD_GEN_W-1:0] lock_gen,
    input wire                  sf_discard,
    input wire [           1:0] store_loss,

    // Frequency acquisition
    output wire        freq_acquire,
    output wire        freq_loop,
    output wire        freq_alias,
    output wire [ 3:0] freq_kp,
    output wire [ 3:0] freq_ki,
    output wire [ 3:0] alias_length,
    output wire [ 3:0] alias_threshold,
    input  wire [23:0] nco_step,
    input  wire        freq_acq_pending,
    input  wire        freq_loop_active,
    input  wire        alias_down,
    input  wire [15:0] alias_metric,

    // Unit events and status
    input wire                      eq_valid,
    input wire [`PKD_MAX_LANES-1:0] eq_lane_valid,
    input wire                      sing_restart,
    input wire                      freq_acq_done,
    input wire                      alias_valid,
    input wire                      alias_false,
    input wire                      sf_sent,
    input wire [               1:0] pilot_slip,

    // Acquisition sequencer
    output wire [2:0] seq_state,
    output wire       seq_restart,
    output wire       seq_eq_restart,
    output wire       seq_out_enable,
    output wire       alias_step,
    output wire       alias_step_down,
    // Signal monitors
    output wire [ 3:0] mon_avg_log2,
    output wire        n0_feedback,
    input  wire [31:0] mon_snr,
    input  wire [31:0] mon_evm_pilot,
    input  wire [31:0] mon_evm_data,
    input  wire [15:0] mon_count,
    input  wire [23:0] n0_estimate,
    input  wire        n0_estimate_valid
);

  // ==========================================================================
  // Register file to commit
  // ==========================================================================
  wire                  commit_write;
  wire [           8:0] set_p;
  wire [          11:0] set_m;
  wire [           1:0] set_format;
  wire [           2:0] set_k;
  wire [           1:0] set_em_iter;
  wire [           1:0] set_em_cand;
  wire [           4:0] set_ma_len;
  wire [           3:0] set_eq_taps;
  wire [          23:0] set_pn_var;
  wire                  commit_held;
  wire                  commit_busy;
  wire [           7:0] commit_error;
  wire                  commit_accepted;
  wire                  commit_refused;
  wire [`PKD_CFG_W-1:0] active_bank = active_epoch ? cfg_bank1 : cfg_bank0;

  // Register file to sequencer
  wire                  seq_enable;
  wire                  seq_restart_write;
  wire [          15:0] timeout_settle;
  wire [          15:0] timeout_cma;
  wire [          15:0] timeout_rde;
  wire [          15:0] timeout_fine;
  wire [           3:0] seq_alias_limit;
  wire                  seq_shift_request;
  wire [           3:0] seq_shift_symbols;
  wire                  seq_shift_accept;
  wire                  seq_freq_done;
  wire [           3:0] seq_alias_fixes;
  wire [          15:0] seq_timer;
  wire [           9:0] seq_frame_timeout;
  wire                  seq_locked;
  wire                  seq_timeout;
  wire                  seq_lock_loss;
  wire                  seq_alias_fix;
  wire                  seq_sync_hold;
  wire                  sync_enable_field;

  // Alias steps from FREQ_CTRL and from the sequencer
  wire                  manual_alias_step;
  wire                  manual_alias_down;
  wire                  seq_alias_step;
  wire                  seq_alias_down;

  assign alias_step      = manual_alias_step | seq_alias_step;
  assign alias_step_down = seq_alias_step ? seq_alias_down : manual_alias_down;

  // Frame sync held in hunt in SETTLE and CMA
  assign sync_enable     = sync_enable_field && !seq_sync_hold;

  // pprot carries no meaning for this slave
  wire                  unused_pprot = ^pprot;

  // ==========================================================================
  // Register file
  // ==========================================================================
  pkd_ctrl_regs #(
      .LANES(LANES)
  ) u_regs (
      .clk              (clk),
      .aresetn          (aresetn),
      .presetn          (presetn),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq),
      .commit_write     (commit_write),
      .set_p            (set_p),
      .set_m            (set_m),
      .set_format       (set_format),
      .set_k            (set_k),
      .set_em_iter      (set_em_iter),
      .set_em_cand      (set_em_cand),
      .set_ma_len       (set_ma_len),
      .set_eq_taps      (set_eq_taps),
      .set_pn_var       (set_pn_var),
      .commit_held      (commit_held),
      .commit_busy      (commit_busy),
      .commit_pending   (commit_pending),
      .commit_error     (commit_error),
      .commit_accepted  (commit_accepted),
      .commit_refused   (commit_refused),
      .active_epoch     (active_epoch),
      .active_bank      (active_bank),
      .gains_busy       (gains_busy),
      .cond_enable      (cond_enable),
      .cond_dc_shift    (cond_dc_shift),
      .cond_iq_shift    (cond_iq_shift),
      .cond_agc_shift   (cond_agc_shift),
      .cond_agc_target  (cond_agc_target),
      .tim_step         (tim_step),
      .sync_enable      (sync_enable_field),
      .sync_threshold   (sync_threshold),
      .sync_confirm     (sync_confirm),
      .sync_miss_limit  (sync_miss_limit),
      .freq_step        (freq_step),
      .n0_default       (n0_default),
      .freq_acquire     (freq_acquire),
      .freq_loop        (freq_loop),
      .freq_alias       (freq_alias),
      .freq_kp          (freq_kp),
      .freq_ki          (freq_ki),
      .alias_length     (alias_length),
      .alias_threshold  (alias_threshold),
      .alias_step       (manual_alias_step),
      .alias_step_down  (manual_alias_down),
      .nco_step         (nco_step),
      .freq_acq_pending (freq_acq_pending),
      .freq_loop_active (freq_loop_active),
      .freq_acq_done    (freq_acq_done),
      .alias_valid      (alias_valid),
      .alias_false      (alias_false),
      .alias_down       (alias_down),
      .alias_metric     (alias_metric),
      .tim_enable       (tim_enable),
      .tim_kp_shift     (tim_kp_shift),
      .tim_ki_shift     (tim_ki_shift),
      .tim_lock         (tim_lock),
      .tim_integral     (tim_integral),
      .tap_addr         (tap_addr),
      .tap_wdata        (tap_wdata),
      .tap_write        (tap_write),
      .tap_rdata        (tap_rdata),
      .row_shift        (row_shift),
      .row_shift_symbols(row_shift_symbols),
      .row_reload       (row_reload),
      .bank_reset       (bank_reset),
      .eq_ctrl          (eq_ctrl),
      .eq_step          (eq_step),
      .eq_block         (eq_block),
      .eq_sing          (eq_sing),
      .eq_dd_track      (eq_dd_track),
      .eq_dd_ref_scale  (eq_dd_ref_scale),
      .eq_dd_settle     (eq_dd_settle),
      .eq_status        (eq_status),
      .eq_conv          (eq_conv),
      .eq_conv_status   (eq_conv_status),
      .epoch_flip       (epoch_flip),
      .sync_lof         (sync_lof),
      .sf_discard       (sf_discard),
      .store_loss       (store_loss),
      .sync_state       (sync_state),
      .sync_hypothesis  (sync_hypothesis),
      .sync_xy_offset   (sync_xy_offset),
      .lock_gen         (lock_gen),
      .sing_restart     (sing_restart),
      .sf_sent          (sf_sent),
      .pilot_slip       (pilot_slip),
      .seq_enable       (seq_enable),
      .seq_restart_write(seq_restart_write),
      .timeout_settle   (timeout_settle),
      .timeout_cma      (timeout_cma),
      .timeout_rde      (timeout_rde),
      .timeout_fine     (timeout_fine),
      .seq_alias_limit  (seq_alias_limit),
      .seq_shift_request(seq_shift_request),
      .seq_shift_symbols(seq_shift_symbols),
      .seq_shift_accept (seq_shift_accept),
      .seq_state        (seq_state),
      .seq_freq_done    (seq_freq_done),
      .seq_alias_fixes  (seq_alias_fixes),
      .seq_timer        (seq_timer),
      .seq_frame_timeout(seq_frame_timeout),
      .agc_settled      (agc_settled),
      .cond_gear        (cond_gear),
      .seq_restart      (seq_restart || seq_eq_restart),
      .seq_locked       (seq_locked),
      .seq_timeout      (seq_timeout),
      .seq_lock_loss    (seq_lock_loss),
      .seq_alias_fix    (seq_alias_fix),
      .mon_avg_log2     (mon_avg_log2),
      .n0_feedback      (n0_feedback),
      .mon_snr          (mon_snr),
      .mon_evm_pilot    (mon_evm_pilot),
      .mon_evm_data     (mon_evm_data),
      .mon_count        (mon_count),
      .n0_estimate      (n0_estimate),
      .n0_estimate_valid(n0_estimate_valid)
  );

  // ==========================================================================
  // Commit and banks
  // ==========================================================================
  pkd_ctrl_commit #(
      .LANES(LANES)
  ) u_commit (
      .clk            (clk),
      .aresetn        (aresetn),
      .presetn        (presetn),
      .commit_write   (commit_write),
      .set_p          (set_p),
      .set_m          (set_m),
      .set_format     (set_format),
      .set_k          (set_k),
      .set_em_iter    (set_em_iter),
      .set_em_cand    (set_em_cand),
      .set_ma_len     (set_ma_len),
      .set_eq_taps    (set_eq_taps),
      .set_pn_var     (set_pn_var),
      .epoch_flip     (epoch_flip),
      .out_epoch      (out_epoch),
      .gains_busy     (gains_busy),
      .sync_state     (sync_state),
      .cfg_bank0      (cfg_bank0),
      .cfg_bank1      (cfg_bank1),
      .active_epoch   (active_epoch),
      .commit_pending (commit_pending),
      .commit_start   (commit_start),
      .commit_bank    (commit_bank),
      .status_held    (commit_held),
      .status_busy    (commit_busy),
      .commit_error   (commit_error),
      .commit_accepted(commit_accepted),
      .commit_refused (commit_refused)
  );

  // ==========================================================================
  // Acquisition sequencer
  // ==========================================================================
  pkd_ctrl_seq u_seq (
      .clk            (clk),
      .aresetn        (aresetn),
      .presetn        (presetn),
      .seq_enable     (seq_enable),
      .restart_write  (seq_restart_write),
      .timeout_settle (timeout_settle),
      .timeout_cma    (timeout_cma),
      .timeout_rde    (timeout_rde),
      .timeout_fine   (timeout_fine),
      .alias_limit    (seq_alias_limit),
      .active_p       (active_bank[`PKD_CFG_P]),
      .active_m       (active_bank[`PKD_CFG_M]),
      .eq_valid       (eq_valid),
      .eq_lane_valid  (eq_lane_valid),
      .tim_lock       (tim_lock),
      .agc_settled    (agc_settled),
      .eq_converged   (eq_converged),
      .sync_state     (sync_state),
      .sync_xy_offset (sync_xy_offset),
      .freq_acq_done  (freq_acq_done),
      .alias_valid    (alias_valid),
      .alias_false    (alias_false),
      .alias_down     (alias_down),
      .shift_request  (seq_shift_request),
      .shift_symbols  (seq_shift_symbols),
      .shift_accept   (seq_shift_accept),
      .seq_state      (seq_state),
      .seq_restart    (seq_restart),
      .seq_eq_restart (seq_eq_restart),
      .seq_out_enable (seq_out_enable),
      .seq_sync_hold  (seq_sync_hold),
      .alias_step     (seq_alias_step),
      .alias_step_down(seq_alias_down),
      .freq_done      (seq_freq_done),
      .alias_fixes    (seq_alias_fixes),
      .timer_units    (seq_timer),
      .frame_timeout  (seq_frame_timeout),
      .event_locked   (seq_locked),
      .event_timeout  (seq_timeout),
      .event_lock_loss(seq_lock_loss),
      .event_alias_fix(seq_alias_fix)
  );

endmodule
