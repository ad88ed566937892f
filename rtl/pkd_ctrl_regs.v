// ============================================================================
// pkd_ctrl_regs.v : APB4 register file
// ============================================================================
`include "pkd_defines.vh"

module pkd_ctrl_regs #(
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
    output wire [`PKD_APB_DATA_W-1:0] prdata,
    output wire                       pready,
    output wire                       pslverr,
    output wire                       irq,

    // Programmed settings and commit
    output wire        commit_write,
    output wire [ 8:0] set_p,
    output wire [11:0] set_m,
    output wire [ 1:0] set_format,
    output wire [ 2:0] set_k,
    output wire [ 1:0] set_em_iter,
    output wire [ 1:0] set_em_cand,
    output wire [ 4:0] set_ma_len,
    output wire [ 3:0] set_eq_taps,
    output wire [23:0] set_pn_var,

    input wire                  commit_held,
    input wire                  commit_busy,
    input wire                  commit_pending,
    input wire [           7:0] commit_error,
    input wire                  commit_accepted,
    input wire                  commit_refused,
    input wire                  active_epoch,
    input wire [`PKD_CFG_W-1:0] active_bank,
    input wire                  gains_busy,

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
    input  wire [15:0] alias_metric,
    // Timing loop
    output wire        tim_enable,
    output wire [ 4:0] tim_kp_shift,
    output wire [ 4:0] tim_ki_shift,
    input  wire        tim_lock,
    input  wire [15:0] tim_integral,

    // Tap window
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
    input  wire [               31:0] eq_status,

    // Events and status
    input wire                  epoch_flip,
    input wire                  sync_lof,
    input wire                  sf_discard,
    input wire [           1:0] store_loss,
    input wire [           1:0] sync_state,
    input wire [           1:0] sync_hypothesis,
    input wire [           3:0] sync_xy_offset,
    input wire [`PKD_GEN_W-1:0] lock_gen,
    input wire                  sing_restart,
    input wire                  sf_sent,
    input wire [           1:0] pilot_slip,

    // Acquisition sequencer
    output wire        seq_enable,
    output wire        seq_restart_write,
    output wire [15:0] timeout_settle,
    output wire [15:0] timeout_cma,
    output wire [15:0] timeout_rde,
    output wire [15:0] timeout_fine,
    output wire [ 3:0] seq_alias_limit,
    input  wire        seq_shift_request,
    input  wire [ 3:0] seq_shift_symbols,
    output wire        seq_shift_accept,
    input  wire [ 2:0] seq_state,
    input  wire        seq_freq_done,
    input  wire [ 3:0] seq_alias_fixes,
    input  wire [15:0] seq_timer,
    input  wire [ 9:0] seq_frame_timeout,
    input  wire        seq_restart,
    input  wire        seq_locked,
    input  wire        seq_timeout,
    input  wire        seq_lock_loss,
    input  wire        seq_alias_fix,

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
  // Register offsets, in words
  // ==========================================================================
  localparam ADDR_W = 10;
  localparam [ADDR_W-1:0] ADDR_BUILD = 10'h000;
  localparam [ADDR_W-1:0] ADDR_CFG_FRAME = 10'h004;
  localparam [ADDR_W-1:0] ADDR_CFG_MODE = 10'h005;
  localparam [ADDR_W-1:0] ADDR_CFG_PN_VAR = 10'h006;
  localparam [ADDR_W-1:0] ADDR_COMMIT = 10'h007;
  localparam [ADDR_W-1:0] ADDR_COMMIT_STATUS = 10'h008;
  localparam [ADDR_W-1:0] ADDR_COMMIT_ERROR = 10'h009;
  localparam [ADDR_W-1:0] ADDR_ACTIVE_FRAME = 10'h00C;
  localparam [ADDR_W-1:0] ADDR_ACTIVE_MODE = 10'h00D;
  localparam [ADDR_W-1:0] ADDR_ACTIVE_PN_VAR = 10'h00E;
  localparam [ADDR_W-1:0] ADDR_ACTIVE_RECIP_P = 10'h00F;
  localparam [ADDR_W-1:0] ADDR_COND_CTRL = 10'h010;
  localparam [ADDR_W-1:0] ADDR_TIM_STEP = 10'h011;
  localparam [ADDR_W-1:0] ADDR_SYNC_CTRL = 10'h012;
  localparam [ADDR_W-1:0] ADDR_SYNC_THRESHOLD = 10'h013;
  localparam [ADDR_W-1:0] ADDR_FREQ_STEP = 10'h014;
  localparam [ADDR_W-1:0] ADDR_N0_DEFAULT = 10'h015;
  localparam [ADDR_W-1:0] ADDR_SYNC_STATUS = 10'h018;
  localparam [ADDR_W-1:0] ADDR_TAP_INDEX = 10'h01C;
  localparam [ADDR_W-1:0] ADDR_TAP_DATA = 10'h01D;
  localparam [ADDR_W-1:0] ADDR_TAP_CTRL = 10'h01E;
  localparam [ADDR_W-1:0] ADDR_IRQ_ENABLE = 10'h020;
  localparam [ADDR_W-1:0] ADDR_IRQ_STATUS = 10'h021;
  localparam [ADDR_W-1:0] ADDR_LOF_COUNT = 10'h024;
  localparam [ADDR_W-1:0] ADDR_DISCARD_COUNT = 10'h025;
  localparam [ADDR_W-1:0] ADDR_ACCEPT_COUNT = 10'h026;
  localparam [ADDR_W-1:0] ADDR_REFUSE_COUNT = 10'h027;
  localparam [ADDR_W-1:0] ADDR_COUNTER_CLEAR = 10'h028;
  localparam [ADDR_W-1:0] ADDR_LOSS_COUNT = 10'h029;
  localparam [ADDR_W-1:0] ADDR_SENT_COUNT = 10'h02A;
  localparam [ADDR_W-1:0] ADDR_RESTART_COUNT = 10'h02B;
  localparam [ADDR_W-1:0] ADDR_SING_COUNT = 10'h02C;
  localparam [ADDR_W-1:0] ADDR_ALIAS_COUNT = 10'h02D;
  localparam [ADDR_W-1:0] ADDR_SLIP_COUNT = 10'h02E;
  localparam [ADDR_W-1:0] ADDR_SNAPSHOT = 10'h02F;
  localparam [ADDR_W-1:0] ADDR_SEQ_CTRL = 10'h030;
  localparam [ADDR_W-1:0] ADDR_SEQ_STATUS = 10'h031;
  localparam [ADDR_W-1:0] ADDR_SEQ_SETTLE = 10'h032;
  localparam [ADDR_W-1:0] ADDR_SEQ_CMA = 10'h033;
  localparam [ADDR_W-1:0] ADDR_SEQ_RDE = 10'h034;
  localparam [ADDR_W-1:0] ADDR_SEQ_FINE = 10'h035;
  localparam [ADDR_W-1:0] ADDR_SEQ_FRAME = 10'h036;
  localparam [ADDR_W-1:0] ADDR_SEQ_ALIAS = 10'h037;
  localparam [ADDR_W-1:0] ADDR_FREQ_CTRL = 10'h03C;
  localparam [ADDR_W-1:0] ADDR_FREQ_LOOP = 10'h03D;
  localparam [ADDR_W-1:0] ADDR_FREQ_STATUS = 10'h03E;
  localparam [ADDR_W-1:0] ADDR_ALIAS_STATUS = 10'h03F;
  localparam [ADDR_W-1:0] ADDR_TIM_LOOP = 10'h038;
  localparam [ADDR_W-1:0] ADDR_TIM_STATUS = 10'h039;
  localparam [ADDR_W-1:0] ADDR_EQ_CTRL = 10'h040;
  localparam [ADDR_W-1:0] ADDR_EQ_STEP = 10'h041;
  localparam [ADDR_W-1:0] ADDR_EQ_BLOCK = 10'h042;
  localparam [ADDR_W-1:0] ADDR_EQ_SING = 10'h043;
  localparam [ADDR_W-1:0] ADDR_EQ_STATUS = 10'h044;
  localparam [ADDR_W-1:0] ADDR_MON_CTRL = 10'h048;
  localparam [ADDR_W-1:0] ADDR_MON_SNR = 10'h049;
  localparam [ADDR_W-1:0] ADDR_MON_EVM_PILOT = 10'h04A;
  localparam [ADDR_W-1:0] ADDR_MON_EVM_DATA = 10'h04B;
  localparam [ADDR_W-1:0] ADDR_N0_ESTIMATE = 10'h04C;
  localparam [ADDR_W-1:0] ADDR_MON_STATUS = 10'h04D;

  // ==========================================================================
  // Reset values and field sizes
  // ==========================================================================
  localparam [31:0] RESET_CFG_FRAME = 32'h0040_0020;
  localparam [31:0] RESET_CFG_MODE = 32'h0F07_1222;
  localparam [31:0] RESET_CFG_PN_VAR = 32'h0029_2D70;
  localparam [31:0] RESET_COND_CTRL = 32'h005B_6887;
  localparam [31:0] RESET_TIM_STEP = 32'h0044_4444;
  localparam [31:0] RESET_SYNC_CTRL = 32'h0003_0801;
  localparam [31:0] RESET_SYNC_THRESHOLD = 32'h0000_4000;
  localparam [31:0] RESET_FREQ_STEP = 32'h0000_0000;
  localparam [31:0] RESET_N0_DEFAULT = 32'h0000_28C4;
  localparam [31:0] RESET_FREQ_CTRL = 32'h0000_2A00;
  localparam [31:0] RESET_FREQ_LOOP = 32'h0000_0600;
  localparam [31:0] RESET_TIM_LOOP = 32'h000D_0100;
  localparam [31:0] RESET_EQ_CTRL = 32'h0000_0000;
  localparam [31:0] RESET_EQ_STEP = 32'h0007_0504;
  localparam [31:0] RESET_EQ_BLOCK = 32'h0000_000F;
  localparam [31:0] RESET_EQ_SING = 32'h0000_8083;
  localparam [31:0] RESET_MON_CTRL = 32'h0000_0008;

  localparam [31:0] MASK_CFG_FRAME = 32'h0FFF_01FF;
  localparam [31:0] MASK_CFG_MODE = 32'h0F1F_3373;
  localparam [31:0] MASK_24 = 32'h00FF_FFFF;
  localparam [31:0] MASK_16 = 32'h0000_FFFF;
  localparam [31:0] MASK_COND_CTRL = 32'h03FF_FFF7;
  localparam [31:0] MASK_SYNC_CTRL = 32'h000F_1F01;
  localparam [31:0] MASK_FREQ_CTRL = 32'h0000_FF27;
  localparam [31:0] MASK_FREQ_LOOP = 32'h0000_0F0F;
  localparam FREQ_STEP_ALIAS = 4;
  localparam [31:0] MASK_TIM_LOOP = 32'h001F_1F01;
  localparam [31:0] MASK_EQ_CTRL = 32'h0000_0013;
  localparam [31:0] MASK_EQ_STEP = 32'h031F_1F1F;
  localparam [31:0] MASK_EQ_BLOCK = 32'h0000_03FF;
  localparam [31:0] MASK_EQ_SING = 32'h0000_FFF3;
  localparam [31:0] MASK_MON_CTRL = 32'h0000_010F;

  localparam IRQ_W = 11;
  localparam IRQ_COMMIT_REFUSED = 0;
  localparam IRQ_EPOCH_FLIP = 1;
  localparam IRQ_LOSS_OF_FRAME = 2;
  localparam IRQ_SF_DISCARD = 3;
  localparam IRQ_SINGULARITY = 4;
  localparam IRQ_SEQ_LOCKED = 5;
  localparam IRQ_SEQ_TIMEOUT = 6;
  localparam IRQ_STORE_LOSS = 7;
  localparam IRQ_LOCK_LOSS = 8;
  localparam IRQ_COMMIT_ACCEPT = 9;
  localparam IRQ_ALIAS_FIX = 10;

  localparam COUNT_W = 32;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam COUNTERS = 10;
  localparam CLEAR_W = COUNTERS;
  localparam SNAPSHOT_W = COUNTERS * COUNT_W;
  localparam LOSS_W = 2;
  localparam COUNT_LOF = 0;
  localparam COUNT_DISCARD = 1;
  localparam COUNT_ACCEPT = 2;
  localparam COUNT_REFUSE = 3;
  localparam COUNT_LOSS = 4;
  localparam COUNT_SENT = 5;
  localparam COUNT_RESTART = 6;
  localparam COUNT_SING = 7;
  localparam COUNT_ALIAS = 8;
  localparam COUNT_SLIP = 9;

  localparam TIMEOUT_W = 16;
  localparam [TIMEOUT_W-1:0] RESET_TIMEOUT_SETTLE = 16'd40;
  localparam [TIMEOUT_W-1:0] RESET_TIMEOUT_CMA = 16'd192;
  localparam [TIMEOUT_W-1:0] RESET_TIMEOUT_RDE = 16'd160;
  localparam [TIMEOUT_W-1:0] RESET_TIMEOUT_FINE = 16'd40;
  localparam [3:0] RESET_ALIAS_LIMIT = 4'd4;
  localparam TAP_INVALID = 4'd15;
  localparam TAP_BUSY_W = 4;
  localparam [TAP_BUSY_W-1:0] TAP_BUSY_CYCLES = 4'd12;

  localparam [4:0] BUILD_LANES = LANES[4:0];
  localparam [4:0] BUILD_MIN_SYMBOLS = (LANES == 16) ? 5'd14 : 5'd3;
  localparam [7:0] BUILD_STORE_BEATS = `PKD_STORE_BEATS;

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg                        pready_reg;
  reg                        pready_next;
  reg  [`PKD_APB_DATA_W-1:0] prdata_reg;
  reg  [`PKD_APB_DATA_W-1:0] prdata_next;
  reg                        pslverr_reg;
  reg                        pslverr_next;

  reg  [               31:0] cfg_frame_reg;
  reg  [               31:0] cfg_frame_next;
  reg  [               31:0] cfg_mode_reg;
  reg  [               31:0] cfg_mode_next;
  reg  [               31:0] cfg_pn_var_reg;
  reg  [               31:0] cfg_pn_var_next;
  reg                        commit_write_reg;
  reg                        commit_write_next;

  reg  [               31:0] cond_ctrl_reg;
  reg  [               31:0] cond_ctrl_next;
  reg  [               31:0] tim_step_reg;
  reg  [               31:0] tim_step_next;
  reg  [               31:0] sync_ctrl_reg;
  reg  [               31:0] sync_ctrl_next;
  reg  [               31:0] sync_threshold_reg;
  reg  [               31:0] sync_threshold_next;
  reg  [               31:0] freq_step_reg;
  reg  [               31:0] freq_step_next;
  reg  [               31:0] n0_default_reg;
  reg  [               31:0] n0_default_next;
  reg  [               31:0] tim_loop_reg;
  reg  [               31:0] tim_loop_next;
  reg  [               31:0] eq_ctrl_reg;
  reg  [               31:0] eq_ctrl_next;
  reg  [               31:0] eq_step_reg;
  reg  [               31:0] eq_step_next;
  reg  [               31:0] eq_block_reg;
  reg  [               31:0] eq_block_next;
  reg  [               31:0] eq_sing_reg;
  reg  [               31:0] eq_sing_next;
  reg  [               31:0] mon_ctrl_reg;
  reg  [               31:0] mon_ctrl_next;

  reg  [                5:0] tap_index_reg;
  reg  [                5:0] tap_index_next;
  reg  [               31:0] tap_wdata_reg;
  reg  [               31:0] tap_wdata_next;
  reg                        tap_write_reg;
  reg                        tap_write_next;
  reg                        bank_reset_reg;
  reg                        bank_reset_next;
  reg                        row_reload_reg;
  reg                        row_reload_next;
  reg                        row_shift_reg;
  reg                        row_shift_next;
  reg  [                3:0] shift_symbols_reg;
  reg  [                3:0] shift_symbols_next;
  reg  [     TAP_BUSY_W-1:0] tap_busy_reg;
  reg  [     TAP_BUSY_W-1:0] tap_busy_next;

  reg  [          IRQ_W-1:0] irq_enable_reg;
  reg  [          IRQ_W-1:0] irq_enable_next;
  reg  [          IRQ_W-1:0] irq_status_reg;
  reg  [          IRQ_W-1:0] irq_status_next;
  reg                        irq_reg;
  reg                        irq_next;

  reg  [        COUNT_W-1:0] lof_count_reg;
  reg  [        COUNT_W-1:0] lof_count_next;
  reg  [        COUNT_W-1:0] discard_count_reg;
  reg  [        COUNT_W-1:0] discard_count_next;
  reg  [        COUNT_W-1:0] accept_count_reg;
  reg  [        COUNT_W-1:0] accept_count_next;
  reg  [        COUNT_W-1:0] refuse_count_reg;
  reg  [        COUNT_W-1:0] refuse_count_next;
  reg  [        COUNT_W-1:0] loss_count_reg;
  reg  [        COUNT_W-1:0] loss_count_next;
  reg  [        COUNT_W-1:0] sent_count_reg;
  reg  [        COUNT_W-1:0] sent_count_next;
  reg  [        COUNT_W-1:0] restart_count_reg;
  reg  [        COUNT_W-1:0] restart_count_next;
  reg  [        COUNT_W-1:0] sing_count_reg;
  reg  [        COUNT_W-1:0] sing_count_next;
  reg  [        COUNT_W-1:0] alias_count_reg;
  reg  [        COUNT_W-1:0] alias_count_next;
  reg  [        COUNT_W-1:0] slip_count_reg;
  reg  [        COUNT_W-1:0] slip_count_next;
  reg  [     SNAPSHOT_W-1:0] snapshot_reg;
  reg  [     SNAPSHOT_W-1:0] snapshot_next;
  reg                        hold_reg;
  reg                        hold_next;

  reg                        seq_enable_reg;
  reg                        seq_enable_next;
  reg                        restart_write_reg;
  reg                        restart_write_next;
  reg  [      TIMEOUT_W-1:0] timeout_settle_reg;
  reg  [      TIMEOUT_W-1:0] timeout_settle_next;
  reg  [      TIMEOUT_W-1:0] timeout_cma_reg;
  reg  [      TIMEOUT_W-1:0] timeout_cma_next;
  reg  [      TIMEOUT_W-1:0] timeout_rde_reg;
  reg  [      TIMEOUT_W-1:0] timeout_rde_next;
  reg  [      TIMEOUT_W-1:0] timeout_fine_reg;
  reg  [      TIMEOUT_W-1:0] timeout_fine_next;
  reg  [                3:0] alias_limit_reg;
  reg  [                3:0] alias_limit_next;

  // ==========================================================================
  // Access decode
  // ==========================================================================
  wire [         ADDR_W-1:0] word = paddr[`PKD_APB_ADDR_W-1:2];
  wire                       aligned = (paddr[1:0] == 2'b00);
  wire                       is_tap_access = (word == ADDR_TAP_DATA) || (word == ADDR_TAP_CTRL);
  wire                       tap_stall = is_tap_access && (tap_busy_reg != {TAP_BUSY_W{1'b0}});
  wire                       access = psel && penable && !pready_reg;
  wire                       perform = access && !tap_stall;

  // The sequencer's row shift yields to a tap window access of the same cycle
  wire                       tap_idle = (tap_busy_reg == {TAP_BUSY_W{1'b0}});
  wire                       tap_used = perform && is_tap_access;
  wire                       shift_accept = seq_shift_request && tap_idle && !tap_used;

  reg                        mapped;
  reg                        read_only;
  reg  [               31:0] read_value;

  // ==========================================================================
  // Frequency acquisition
  // ==========================================================================
  reg  [               31:0] freq_ctrl_reg;
  reg  [               31:0] freq_ctrl_next;
  reg  [               31:0] freq_loop_reg;
  reg  [               31:0] freq_loop_next;
  reg                        alias_step_reg;
  reg                        alias_step_next;

  // Counts and the last verdict follow the datapath reset.
  reg  [                3:0] acq_count_reg;
  reg  [                7:0] alias_verdicts_reg;
  reg                        alias_false_reg;
  reg                        alias_down_reg;
  reg  [               15:0] alias_metric_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      acq_count_reg    <= 4'd0;
      alias_verdicts_reg  <= 8'd0;
      alias_false_reg  <= 1'b0;
      alias_down_reg   <= 1'b0;
      alias_metric_reg <= 16'd0;
    end else begin
      if (freq_acq_done) begin
        acq_count_reg <= acq_count_reg + 1'b1;
      end
      if (alias_valid) begin
        alias_verdicts_reg  <= alias_verdicts_reg + 1'b1;
        alias_false_reg  <= alias_false;
        alias_down_reg   <= alias_down;
        alias_metric_reg <= alias_metric;
      end
    end
  end

  wire [31:0] status_freq = aresetn ?
      {acq_count_reg, 2'd0, freq_loop_active, freq_acq_pending, nco_step} : 32'd0;
  wire [31:0] status_alias = aresetn ?
      {alias_metric_reg, alias_verdicts_reg, 6'd0, alias_down_reg, alias_false_reg} : 32'd0;

  wire [     SNAPSHOT_W-1:0] live_counts;
  wire [     SNAPSHOT_W-1:0] read_counts;

  // Datapath status reads as zero while the datapath is in reset
  wire [1:0] status_sync_state = aresetn ? sync_state : 2'd0;
  wire [1:0] status_hypothesis = aresetn ? sync_hypothesis : 2'd0;
  wire [3:0] status_xy_offset = aresetn ? sync_xy_offset : 4'd0;
  wire [`PKD_GEN_W-1:0] status_lock_gen = aresetn ? lock_gen : {`PKD_GEN_W{1'b0}};
  wire status_gains_busy = aresetn && gains_busy;

  assign live_counts = {
    slip_count_reg,
    alias_count_reg,
    sing_count_reg,
    restart_count_reg,
    sent_count_reg,
    loss_count_reg,
    refuse_count_reg,
    accept_count_reg,
    discard_count_reg,
    lof_count_reg
  };
  assign read_counts = hold_reg ? snapshot_reg : live_counts;
  wire                       status_tim_lock = aresetn && tim_lock;
  wire [               15:0] status_tim_integral = aresetn ? tim_integral : 16'd0;
  wire [               31:0] status_eq = aresetn ? eq_status : 32'd0;
  wire [               31:0] status_mon_snr = aresetn ? mon_snr : 32'd0;
  wire [               31:0] status_evm_pilot = aresetn ? mon_evm_pilot : 32'd0;
  wire [               31:0] status_evm_data = aresetn ? mon_evm_data : 32'd0;
  wire [               15:0] status_mon_count = aresetn ? mon_count : 16'd0;
  wire [               23:0] status_n0_estimate = aresetn ? n0_estimate : 24'd0;
  wire                       status_n0_valid = aresetn && n0_estimate_valid;

  always @* begin
    mapped     = 1'b1;
    read_only  = 1'b0;
    read_value = 32'd0;
    case (word)
      ADDR_BUILD: begin
        read_only  = 1'b1;
        read_value = {8'd0, BUILD_STORE_BEATS, 3'd0, BUILD_MIN_SYMBOLS, 3'd0, BUILD_LANES};
      end
      ADDR_CFG_FRAME:      read_value = cfg_frame_reg;
      ADDR_CFG_MODE:       read_value = cfg_mode_reg;
      ADDR_CFG_PN_VAR:     read_value = cfg_pn_var_reg;
      ADDR_COMMIT:         read_value = 32'd0;
      ADDR_COMMIT_STATUS: begin
        read_only = 1'b1;
        read_value = {
          26'd0, status_gains_busy, active_epoch, 1'b0, commit_pending, commit_held, commit_busy
        };
      end
      ADDR_COMMIT_ERROR: begin
        read_only  = 1'b1;
        read_value = {24'd0, commit_error};
      end
      ADDR_ACTIVE_FRAME: begin
        read_only  = 1'b1;
        read_value = {4'd0, active_bank[`PKD_CFG_M], 7'd0, active_bank[`PKD_CFG_P]};
      end
      ADDR_ACTIVE_MODE: begin
        read_only = 1'b1;
        read_value = {
          4'd0,
          active_bank[`PKD_CFG_EQ_TAPS],
          3'd0,
          active_bank[`PKD_CFG_MA_LEN],
          2'd0,
          active_bank[`PKD_CFG_EM_CAND],
          2'd0,
          active_bank[`PKD_CFG_EM_ITER],
          1'b0,
          active_bank[`PKD_CFG_K],
          2'd0,
          active_bank[`PKD_CFG_FORMAT]
        };
      end
      ADDR_ACTIVE_PN_VAR: begin
        read_only  = 1'b1;
        read_value = {8'd0, active_bank[`PKD_CFG_PN_VAR]};
      end
      ADDR_ACTIVE_RECIP_P: begin
        read_only  = 1'b1;
        read_value = {14'd0, active_bank[`PKD_CFG_RECIP_P]};
      end
      ADDR_COND_CTRL:      read_value = cond_ctrl_reg;
      ADDR_TIM_STEP:       read_value = tim_step_reg;
      ADDR_SYNC_CTRL:      read_value = sync_ctrl_reg;
      ADDR_SYNC_THRESHOLD: read_value = sync_threshold_reg;
      ADDR_FREQ_STEP:      read_value = freq_step_reg;
      ADDR_N0_DEFAULT:     read_value = n0_default_reg;
      ADDR_SYNC_STATUS: begin
        read_only = 1'b1;
        read_value = {
          13'd0,
          status_lock_gen,
          4'd0,
          status_xy_offset,
          2'd0,
          status_hypothesis,
          2'd0,
          status_sync_state
        };
      end
      ADDR_TAP_INDEX:      read_value = {26'd0, tap_index_reg};
      ADDR_TAP_DATA:       read_value = tap_rdata;
      ADDR_TAP_CTRL:       read_value = 32'd0;
      ADDR_IRQ_ENABLE:     read_value = {21'd0, irq_enable_reg};
      ADDR_IRQ_STATUS:     read_value = {21'd0, irq_status_reg};
      ADDR_LOF_COUNT: begin
        read_only  = 1'b1;
        read_value = read_counts[COUNT_LOF*COUNT_W+:COUNT_W];
      end
      ADDR_DISCARD_COUNT: begin
        read_only  = 1'b1;
        read_value = read_counts[COUNT_DISCARD*COUNT_W+:COUNT_W];
      end
      ADDR_ACCEPT_COUNT: begin
        read_only  = 1'b1;
        read_value = read_counts[COUNT_ACCEPT*COUNT_W+:COUNT_W];
      end
      ADDR_REFUSE_COUNT: begin
        read_only  = 1'b1;
        read_value = read_counts[COUNT_REFUSE*COUNT_W+:COUNT_W];
      end
      ADDR_COUNTER_CLEAR:  read_value = 32'd0;
      ADDR_LOSS_COUNT: begin
        read_only  = 1'b1;
        read_value = read_counts[COUNT_LOSS*COUNT_W+:COUNT_W];
      end
      ADDR_MON_CTRL:       read_value = mon_ctrl_reg;
      ADDR_MON_SNR: begin
        read_only  = 1'b1;
        read_value = status_mon_snr;
      end
      ADDR_MON_EVM_PILOT: begin
        read_only  = 1'b1;
        read_value = status_evm_pilot;
      end
      ADDR_MON_EVM_DATA: begin
        read_only  = 1'b1;
        read_value = status_evm_data;
      end
      ADDR_N0_ESTIMATE: begin
        read_only  = 1'b1;
        read_value = {status_n0_valid, 7'd0, status_n0_estimate};
      end
      ADDR_MON_STATUS: begin
        read_only  = 1'b1;
        read_value = {16'd0, status_mon_count};
      end
      ADDR_EQ_CTRL:        read_value = eq_ctrl_reg;
      ADDR_EQ_STEP:        read_value = eq_step_reg;
      ADDR_EQ_BLOCK:       read_value = eq_block_reg;
      ADDR_EQ_SING:        read_value = eq_sing_reg;
      ADDR_EQ_STATUS: begin
        read_only  = 1'b1;
        read_value = status_eq;
      end
      ADDR_TIM_LOOP:       read_value = tim_loop_reg;
      ADDR_TIM_STATUS: begin
        read_only  = 1'b1;
        read_value = {status_tim_integral, 15'd0, status_tim_lock};
      end
      ADDR_FREQ_CTRL:      read_value = freq_ctrl_reg;
      ADDR_FREQ_LOOP:      read_value = freq_loop_reg;
      ADDR_FREQ_STATUS: begin
        read_only  = 1'b1;
        read_value = status_freq;
      end
      ADDR_ALIAS_STATUS: begin
        read_only  = 1'b1;
        read_value = status_alias;
      end
      ADDR_SENT_COUNT: begin
        read_only  = 1'b1;
        read_value = read_counts[COUNT_SENT*COUNT_W+:COUNT_W];
      end
      ADDR_RESTART_COUNT: begin
        read_only  = 1'b1;
        read_value = read_counts[COUNT_RESTART*COUNT_W+:COUNT_W];
      end
      ADDR_SING_COUNT: begin
        read_only  = 1'b1;
        read_value = read_counts[COUNT_SING*COUNT_W+:COUNT_W];
      end
      ADDR_ALIAS_COUNT: begin
        read_only  = 1'b1;
        read_value = read_counts[COUNT_ALIAS*COUNT_W+:COUNT_W];
      end
      ADDR_SLIP_COUNT: begin
        read_only  = 1'b1;
        read_value = read_counts[COUNT_SLIP*COUNT_W+:COUNT_W];
      end
      ADDR_SNAPSHOT:       read_value = {31'd0, hold_reg};
      ADDR_SEQ_CTRL:       read_value = {31'd0, seq_enable_reg};
      ADDR_SEQ_STATUS: begin
        read_only = 1'b1;
        read_value = {
          seq_timer, 4'd0, seq_alias_fixes, 2'd0, seq_shift_request, seq_freq_done, 1'b0, seq_state
        };
      end
      ADDR_SEQ_SETTLE:     read_value = {16'd0, timeout_settle_reg};
      ADDR_SEQ_CMA:        read_value = {16'd0, timeout_cma_reg};
      ADDR_SEQ_RDE:        read_value = {16'd0, timeout_rde_reg};
      ADDR_SEQ_FINE:       read_value = {16'd0, timeout_fine_reg};
      ADDR_SEQ_FRAME: begin
        read_only  = 1'b1;
        read_value = {22'd0, seq_frame_timeout};
      end
      ADDR_SEQ_ALIAS:      read_value = {28'd0, alias_limit_reg};
      default:             mapped = 1'b0;
    endcase
  end

  wire write_error = pwrite && ((pstrb != 4'b1111) || read_only ||
                     ((word == ADDR_TAP_INDEX) && (pwdata[3:0] == TAP_INVALID)));
  wire error = !mapped || !aligned || write_error;
  wire write = perform && pwrite && !error;

  // ==========================================================================
  // Counters
  // ==========================================================================
  // Store losses and pilot slips can bring two events in one cycle
  function [COUNT_W-1:0] count_add;
    input [COUNT_W-1:0] count;
    input clear;
    input [LOSS_W-1:0] amount;
    reg [COUNT_W:0] sum;
    begin
      sum = {1'b0, count} + {{(COUNT_W + 1 - LOSS_W) {1'b0}}, amount};
      if (clear) begin
        count_add = {{(COUNT_W - LOSS_W) {1'b0}}, amount};
      end else if (sum[COUNT_W]) begin
        count_add = COUNT_MAX;
      end else begin
        count_add = sum[COUNT_W-1:0];
      end
    end
  endfunction

  // ==========================================================================
  // Next state
  // ==========================================================================
  reg [IRQ_W-1:0] irq_events;

  always @* begin
    irq_events                     = {IRQ_W{1'b0}};
    irq_events[IRQ_COMMIT_REFUSED] = commit_refused;
    irq_events[IRQ_EPOCH_FLIP]     = epoch_flip;
    irq_events[IRQ_LOSS_OF_FRAME]  = sync_lof;
    irq_events[IRQ_SF_DISCARD]     = sf_discard;
    irq_events[IRQ_SINGULARITY]    = sing_restart;
    irq_events[IRQ_SEQ_LOCKED]     = seq_locked;
    irq_events[IRQ_SEQ_TIMEOUT]    = seq_timeout;
    irq_events[IRQ_STORE_LOSS]     = (store_loss != {LOSS_W{1'b0}});
    irq_events[IRQ_LOCK_LOSS]      = seq_lock_loss;
    irq_events[IRQ_COMMIT_ACCEPT]  = commit_accepted;
    irq_events[IRQ_ALIAS_FIX]      = seq_alias_fix;
  end

  // Snapshot and pilot slips
  wire snapshot_take = write && (word == ADDR_SNAPSHOT) && pwdata[0];
  wire snapshot_clear = write && (word == ADDR_SNAPSHOT) && pwdata[1];
  wire [LOSS_W-1:0] slip_amount = {1'b0, pilot_slip[0]} + {1'b0, pilot_slip[1]};

  wire [CLEAR_W-1:0] clear_bits = (write && (word == ADDR_COUNTER_CLEAR)) ?
      pwdata[CLEAR_W-1:0] : {CLEAR_W{snapshot_clear}};
  wire [  IRQ_W-1:0] w1c_bits = (write && (word == ADDR_IRQ_STATUS)) ?
      pwdata[IRQ_W-1:0] : {IRQ_W{1'b0}};

  always @* begin
    pready_next         = perform;
    prdata_next         = (perform && !pwrite && !error) ? read_value : 32'd0;
    pslverr_next        = perform && error;

    cfg_frame_next      = cfg_frame_reg;
    cfg_mode_next       = cfg_mode_reg;
    cfg_pn_var_next     = cfg_pn_var_reg;
    commit_write_next   = 1'b0;
    cond_ctrl_next      = cond_ctrl_reg;
    tim_step_next       = tim_step_reg;
    sync_ctrl_next      = sync_ctrl_reg;
    sync_threshold_next = sync_threshold_reg;
    freq_step_next      = freq_step_reg;
    n0_default_next     = n0_default_reg;
    freq_ctrl_next      = freq_ctrl_reg;
    freq_loop_next      = freq_loop_reg;
    alias_step_next     = 1'b0;
    tim_loop_next       = tim_loop_reg;
    eq_ctrl_next        = eq_ctrl_reg;
    eq_step_next        = eq_step_reg;
    eq_block_next       = eq_block_reg;
    eq_sing_next        = eq_sing_reg;
    mon_ctrl_next       = mon_ctrl_reg;
    tap_index_next      = tap_index_reg;
    tap_wdata_next      = tap_wdata_reg;
    tap_write_next      = 1'b0;
    bank_reset_next     = 1'b0;
    row_reload_next     = 1'b0;
    row_shift_next      = 1'b0;
    shift_symbols_next  = shift_symbols_reg;
    tap_busy_next       = (tap_busy_reg == {TAP_BUSY_W{1'b0}}) ? tap_busy_reg : tap_busy_reg - 1'b1;
    irq_enable_next     = irq_enable_reg;
    hold_next           = hold_reg;
    seq_enable_next     = seq_enable_reg;
    restart_write_next  = 1'b0;
    timeout_settle_next = timeout_settle_reg;
    timeout_cma_next    = timeout_cma_reg;
    timeout_rde_next    = timeout_rde_reg;
    timeout_fine_next   = timeout_fine_reg;
    alias_limit_next    = alias_limit_reg;

    // Sequencer row shift
    if (shift_accept) begin
      row_shift_next     = 1'b1;
      shift_symbols_next = seq_shift_symbols;
      tap_busy_next      = TAP_BUSY_CYCLES;
    end

    // Register writes
    if (write) begin
      case (word)
        ADDR_CFG_FRAME:      cfg_frame_next = pwdata & MASK_CFG_FRAME;
        ADDR_CFG_MODE:       cfg_mode_next = pwdata & MASK_CFG_MODE;
        ADDR_CFG_PN_VAR:     cfg_pn_var_next = pwdata & MASK_24;
        ADDR_COMMIT:         commit_write_next = pwdata[0];
        ADDR_COND_CTRL:      cond_ctrl_next = pwdata & MASK_COND_CTRL;
        ADDR_TIM_STEP:       tim_step_next = pwdata & MASK_24;
        ADDR_SYNC_CTRL:      sync_ctrl_next = pwdata & MASK_SYNC_CTRL;
        ADDR_SYNC_THRESHOLD: sync_threshold_next = pwdata & MASK_16;
        ADDR_FREQ_STEP:      freq_step_next = pwdata & MASK_16;
        ADDR_N0_DEFAULT:     n0_default_next = pwdata & MASK_24;
        ADDR_FREQ_CTRL: begin
          freq_ctrl_next  = pwdata & MASK_FREQ_CTRL;
          alias_step_next = pwdata[FREQ_STEP_ALIAS];
        end
        ADDR_FREQ_LOOP:      freq_loop_next = pwdata & MASK_FREQ_LOOP;
        ADDR_MON_CTRL:       mon_ctrl_next = pwdata & MASK_MON_CTRL;
        ADDR_TAP_INDEX:      tap_index_next = pwdata[5:0];
        ADDR_TAP_DATA: begin
          tap_wdata_next = pwdata;
          tap_write_next = 1'b1;
          tap_busy_next  = TAP_BUSY_CYCLES;
        end
        ADDR_TAP_CTRL: begin
          shift_symbols_next = pwdata[11:8];
          if (pwdata[0]) begin
            bank_reset_next = 1'b1;
            tap_busy_next   = TAP_BUSY_CYCLES;
          end else if (pwdata[1]) begin
            row_reload_next = 1'b1;
            tap_busy_next   = TAP_BUSY_CYCLES;
          end else if (pwdata[2]) begin
            row_shift_next = 1'b1;
            tap_busy_next  = TAP_BUSY_CYCLES;
          end
        end
        ADDR_IRQ_ENABLE:     irq_enable_next = pwdata[IRQ_W-1:0];
        ADDR_SNAPSHOT:       hold_next = pwdata[0];
        ADDR_SEQ_CTRL: begin
          seq_enable_next    = pwdata[0];
          restart_write_next = pwdata[0] && pwdata[1];
        end
        ADDR_SEQ_SETTLE:     timeout_settle_next = pwdata[TIMEOUT_W-1:0];
        ADDR_SEQ_CMA:        timeout_cma_next = pwdata[TIMEOUT_W-1:0];
        ADDR_SEQ_RDE:        timeout_rde_next = pwdata[TIMEOUT_W-1:0];
        ADDR_SEQ_FINE:       timeout_fine_next = pwdata[TIMEOUT_W-1:0];
        ADDR_SEQ_ALIAS:      alias_limit_next = pwdata[3:0];
        ADDR_TIM_LOOP:       tim_loop_next = pwdata & MASK_TIM_LOOP;
        ADDR_EQ_CTRL:        eq_ctrl_next = pwdata & MASK_EQ_CTRL;
        ADDR_EQ_STEP:        eq_step_next = pwdata & MASK_EQ_STEP;
        ADDR_EQ_BLOCK:       eq_block_next = pwdata & MASK_EQ_BLOCK;
        ADDR_EQ_SING:        eq_sing_next = pwdata & MASK_EQ_SING;
        default:             ;
      endcase
    end

    // Interrupts, where an event wins over a clear in the same cycle
    irq_status_next    = (irq_status_reg & ~w1c_bits) | irq_events;
    irq_next           = |(irq_status_reg & irq_enable_reg);

    lof_count_next     = count_add(lof_count_reg, clear_bits[0], {1'b0, sync_lof});
    discard_count_next = count_add(discard_count_reg, clear_bits[1], {1'b0, sf_discard});
    accept_count_next  = count_add(accept_count_reg, clear_bits[2], {1'b0, commit_accepted});
    refuse_count_next  = count_add(refuse_count_reg, clear_bits[3], {1'b0, commit_refused});
    loss_count_next    = count_add(loss_count_reg, clear_bits[4], store_loss);
    sent_count_next    = count_add(sent_count_reg, clear_bits[5], {1'b0, sf_sent});
    restart_count_next = count_add(restart_count_reg, clear_bits[6], {1'b0, seq_restart});
    sing_count_next    = count_add(sing_count_reg, clear_bits[7], {1'b0, sing_restart});
    alias_count_next   = count_add(alias_count_reg, clear_bits[8], {1'b0, seq_alias_fix});
    slip_count_next    = count_add(slip_count_reg, clear_bits[9], slip_amount);
    snapshot_next      = snapshot_take ? live_counts : snapshot_reg;
  end

  // ==========================================================================
  // State
  // ==========================================================================
  always @(posedge clk) begin
    if (!presetn) begin
      pready_reg         <= 1'b0;
      prdata_reg         <= 32'd0;
      pslverr_reg        <= 1'b0;
      cfg_frame_reg      <= RESET_CFG_FRAME;
      cfg_mode_reg       <= RESET_CFG_MODE;
      cfg_pn_var_reg     <= RESET_CFG_PN_VAR;
      commit_write_reg   <= 1'b0;
      cond_ctrl_reg      <= RESET_COND_CTRL;
      tim_step_reg       <= RESET_TIM_STEP;
      sync_ctrl_reg      <= RESET_SYNC_CTRL;
      sync_threshold_reg <= RESET_SYNC_THRESHOLD;
      freq_step_reg      <= RESET_FREQ_STEP;
      n0_default_reg     <= RESET_N0_DEFAULT;
      freq_ctrl_reg      <= RESET_FREQ_CTRL;
      freq_loop_reg      <= RESET_FREQ_LOOP;
      alias_step_reg     <= 1'b0;
      tim_loop_reg       <= RESET_TIM_LOOP;
      eq_ctrl_reg        <= RESET_EQ_CTRL;
      eq_step_reg        <= RESET_EQ_STEP;
      eq_block_reg       <= RESET_EQ_BLOCK;
      eq_sing_reg        <= RESET_EQ_SING;
      mon_ctrl_reg       <= RESET_MON_CTRL;
      tap_index_reg      <= 6'd0;
      tap_wdata_reg      <= 32'd0;
      tap_write_reg      <= 1'b0;
      bank_reset_reg     <= 1'b0;
      row_reload_reg     <= 1'b0;
      row_shift_reg      <= 1'b0;
      shift_symbols_reg  <= 4'd0;
      tap_busy_reg       <= {TAP_BUSY_W{1'b0}};
      irq_enable_reg     <= {IRQ_W{1'b0}};
      irq_status_reg     <= {IRQ_W{1'b0}};
      irq_reg            <= 1'b0;
      lof_count_reg      <= {COUNT_W{1'b0}};
      discard_count_reg  <= {COUNT_W{1'b0}};
      accept_count_reg   <= {COUNT_W{1'b0}};
      refuse_count_reg   <= {COUNT_W{1'b0}};
      loss_count_reg     <= {COUNT_W{1'b0}};
      sent_count_reg     <= {COUNT_W{1'b0}};
      restart_count_reg  <= {COUNT_W{1'b0}};
      sing_count_reg     <= {COUNT_W{1'b0}};
      alias_count_reg    <= {COUNT_W{1'b0}};
      slip_count_reg     <= {COUNT_W{1'b0}};
      snapshot_reg       <= {SNAPSHOT_W{1'b0}};
      hold_reg           <= 1'b0;
      seq_enable_reg     <= 1'b0;
      restart_write_reg  <= 1'b0;
      timeout_settle_reg <= RESET_TIMEOUT_SETTLE;
      timeout_cma_reg    <= RESET_TIMEOUT_CMA;
      timeout_rde_reg    <= RESET_TIMEOUT_RDE;
      timeout_fine_reg   <= RESET_TIMEOUT_FINE;
      alias_limit_reg    <= RESET_ALIAS_LIMIT;
    end else begin
      pready_reg         <= pready_next;
      prdata_reg         <= prdata_next;
      pslverr_reg        <= pslverr_next;
      cfg_frame_reg      <= cfg_frame_next;
      cfg_mode_reg       <= cfg_mode_next;
      cfg_pn_var_reg     <= cfg_pn_var_next;
      commit_write_reg   <= commit_write_next;
      cond_ctrl_reg      <= cond_ctrl_next;
      tim_step_reg       <= tim_step_next;
      sync_ctrl_reg      <= sync_ctrl_next;
      sync_threshold_reg <= sync_threshold_next;
      freq_step_reg      <= freq_step_next;
      n0_default_reg     <= n0_default_next;
      freq_ctrl_reg      <= freq_ctrl_next;
      freq_loop_reg      <= freq_loop_next;
      alias_step_reg     <= alias_step_next;
      tim_loop_reg       <= tim_loop_next;
      eq_ctrl_reg        <= eq_ctrl_next;
      eq_step_reg        <= eq_step_next;
      eq_block_reg       <= eq_block_next;
      eq_sing_reg        <= eq_sing_next;
      mon_ctrl_reg       <= mon_ctrl_next;
      tap_index_reg      <= tap_index_next;
      tap_wdata_reg      <= tap_wdata_next;
      tap_write_reg      <= tap_write_next;
      bank_reset_reg     <= bank_reset_next;
      row_reload_reg     <= row_reload_next;
      row_shift_reg      <= row_shift_next;
      shift_symbols_reg  <= shift_symbols_next;
      tap_busy_reg       <= tap_busy_next;
      irq_enable_reg     <= irq_enable_next;
      irq_status_reg     <= irq_status_next;
      irq_reg            <= irq_next;
      lof_count_reg      <= lof_count_next;
      discard_count_reg  <= discard_count_next;
      accept_count_reg   <= accept_count_next;
      refuse_count_reg   <= refuse_count_next;
      loss_count_reg     <= loss_count_next;
      sent_count_reg     <= sent_count_next;
      restart_count_reg  <= restart_count_next;
      sing_count_reg     <= sing_count_next;
      alias_count_reg    <= alias_count_next;
      slip_count_reg     <= slip_count_next;
      snapshot_reg       <= snapshot_next;
      hold_reg           <= hold_next;
      seq_enable_reg     <= seq_enable_next;
      restart_write_reg  <= restart_write_next;
      timeout_settle_reg <= timeout_settle_next;
      timeout_cma_reg    <= timeout_cma_next;
      timeout_rde_reg    <= timeout_rde_next;
      timeout_fine_reg   <= timeout_fine_next;
      alias_limit_reg    <= alias_limit_next;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // pready must fall in the first cycle of presetn, before the reset edge
  assign prdata            = presetn ? prdata_reg : 32'd0;
  assign pready            = presetn && pready_reg;
  assign pslverr           = presetn && pslverr_reg;
  assign irq               = irq_reg;

  assign commit_write      = commit_write_reg;
  assign set_p             = cfg_frame_reg[8:0];
  assign set_m             = cfg_frame_reg[27:16];
  assign set_format        = cfg_mode_reg[1:0];
  assign set_k             = cfg_mode_reg[6:4];
  assign set_em_iter       = cfg_mode_reg[9:8];
  assign set_em_cand       = cfg_mode_reg[13:12];
  assign set_ma_len        = cfg_mode_reg[20:16];
  assign set_eq_taps       = cfg_mode_reg[27:24];
  assign set_pn_var        = cfg_pn_var_reg[23:0];

  assign cond_enable       = cond_ctrl_reg[2:0];
  assign cond_dc_shift     = cond_ctrl_reg[7:4];
  assign cond_iq_shift     = cond_ctrl_reg[11:8];
  assign cond_agc_shift    = cond_ctrl_reg[15:12];
  assign cond_agc_target   = cond_ctrl_reg[25:16];
  assign tim_step          = tim_step_reg[23:0];
  assign sync_enable       = sync_ctrl_reg[0];
  assign sync_confirm      = sync_ctrl_reg[12:8];
  assign sync_miss_limit   = sync_ctrl_reg[19:16];
  assign sync_threshold    = sync_threshold_reg[15:0];
  assign freq_step         = freq_step_reg[15:0];
  assign n0_default        = n0_default_reg[23:0];
  assign tim_enable        = tim_loop_reg[0];
  assign tim_kp_shift      = tim_loop_reg[12:8];
  assign tim_ki_shift      = tim_loop_reg[20:16];

  assign freq_acquire      = freq_ctrl_reg[0];
  assign freq_loop         = freq_ctrl_reg[1];
  assign freq_alias        = freq_ctrl_reg[2];
  assign alias_step        = alias_step_reg;
  assign alias_step_down   = freq_ctrl_reg[5];
  assign alias_length      = freq_ctrl_reg[11:8];
  assign alias_threshold   = freq_ctrl_reg[15:12];
  assign freq_kp           = freq_loop_reg[3:0];
  assign freq_ki           = freq_loop_reg[11:8];
  assign eq_ctrl           = eq_ctrl_reg[`PKD_EQ_CTRL_W-1:0];
  assign eq_step           = eq_step_reg[`PKD_EQ_STEP_W-1:0];
  assign eq_block          = eq_block_reg[`PKD_EQ_BLOCK_W-1:0];
  assign eq_sing           = eq_sing_reg[`PKD_EQ_SING_W-1:0];
  assign mon_avg_log2      = mon_ctrl_reg[3:0];
  assign n0_feedback       = mon_ctrl_reg[8];

  assign tap_addr          = {2'b00, tap_index_reg};
  assign tap_wdata         = tap_wdata_reg;
  assign tap_write         = tap_write_reg;
  assign bank_reset        = bank_reset_reg;
  assign row_reload        = row_reload_reg;
  assign row_shift         = row_shift_reg;
  assign row_shift_symbols = shift_symbols_reg;

  assign seq_enable        = seq_enable_reg;
  assign seq_restart_write = restart_write_reg;
  assign timeout_settle    = timeout_settle_reg;
  assign timeout_cma       = timeout_cma_reg;
  assign timeout_rde       = timeout_rde_reg;
  assign timeout_fine      = timeout_fine_reg;
  assign seq_alias_limit   = alias_limit_reg;
  assign seq_shift_accept  = shift_accept;

endmodule
