// ============================================================================
// pkd_ctrl.v : registers, settings banks and commit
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

    // Tap window and row requests
    output wire [ 7:0] tap_addr,
    output wire [31:0] tap_wdata,
    output wire        tap_write,
    input  wire [31:0] tap_rdata,
    output wire        row_shift,
    output wire [ 3:0] row_shift_symbols,
    output wire        row_reload,
    output wire        bank_reset,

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
    output wire        alias_step,
    output wire        alias_step_down,
    input  wire [23:0] nco_step,
    input  wire        freq_acq_pending,
    input  wire        freq_loop_active,
    input  wire        freq_acq_done,
    input  wire        alias_valid,
    input  wire        alias_false,
    input  wire        alias_down,
    input  wire [15:0] alias_metric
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
      .sync_enable      (sync_enable),
      .sync_threshold   (sync_threshold),
      .sync_confirm     (sync_confirm),
      .sync_miss_limit  (sync_miss_limit),
      .freq_step        (freq_step),
      .n0_default       (n0_default),
      .tim_enable       (tim_enable),
      .tim_kp_shift     (tim_kp_shift),
      .tim_ki_shift     (tim_ki_shift),
      .tim_lock         (tim_lock),
      .tim_integral     (tim_integral),
      .freq_acquire     (freq_acquire),
      .freq_loop        (freq_loop),
      .freq_alias       (freq_alias),
      .freq_kp          (freq_kp),
      .freq_ki          (freq_ki),
      .alias_length     (alias_length),
      .alias_threshold  (alias_threshold),
      .alias_step       (alias_step),
      .alias_step_down  (alias_step_down),
      .nco_step         (nco_step),
      .freq_acq_pending (freq_acq_pending),
      .freq_loop_active (freq_loop_active),
      .freq_acq_done    (freq_acq_done),
      .alias_valid      (alias_valid),
      .alias_false      (alias_false),
      .alias_down       (alias_down),
      .alias_metric     (alias_metric),
      .tap_addr         (tap_addr),
      .tap_wdata        (tap_wdata),
      .tap_write        (tap_write),
      .tap_rdata        (tap_rdata),
      .row_shift        (row_shift),
      .row_shift_symbols(row_shift_symbols),
      .row_reload       (row_reload),
      .bank_reset       (bank_reset),
      .epoch_flip       (epoch_flip),
      .sync_lof         (sync_lof),
      .sf_discard       (sf_discard),
      .store_loss       (store_loss),
      .sync_state       (sync_state),
      .sync_hypothesis  (sync_hypothesis),
      .sync_xy_offset   (sync_xy_offset),
      .lock_gen         (lock_gen)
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

endmodule
