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
    output wire [                4:0] eq_dd_track,
    output wire [                5:0] eq_dd_ref_scale,
    output wire [                7:0] eq_dd_settle,
    input  wire [               31:0] eq_status,
    output wire [ `PKD_EQ_CONV_W-1:0] eq_conv,
    input  wire [               31:0] eq_conv_status,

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
    input  wire        agc_settled,
    input  wire [ 2:0] cond_gear,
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
  localparam ADDR_W = `PKD_APB_ADDR_W - 2;
  localparam [ADDR_W-1:0] ADDR_BUILD = 10'h000;
  localparam [ADDR_W-1:0] ADDR_ID = 10'h001;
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
  localparam [ADDR_W-1:0] ADDR_SEQ_CTRL = 10'h030;
  localparam [ADDR_W-1:0] ADDR_FREQ_CTRL = 10'h03C;

  // Request bits of words held in the unit blocks
  localparam SEQ_ENABLE = 0;
  localparam SEQ_RESTART = 1;
  localparam FREQ_STEP_ALIAS = 4;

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

  localparam [31:0] MASK_CFG_FRAME = 32'h0FFF_01FF;
  localparam [31:0] MASK_CFG_MODE = 32'h0F1F_3373;
  localparam [31:0] MASK_24 = 32'h00FF_FFFF;
  localparam [31:0] MASK_16 = 32'h0000_FFFF;
  localparam [31:0] MASK_COND_CTRL = 32'h03FF_FFF7;
  localparam [31:0] MASK_SYNC_CTRL = 32'h000F_1F01;

  localparam TAP_INVALID = 4'd15;
  localparam TAP_BUSY_W = 4;
  localparam [TAP_BUSY_W-1:0] TAP_BUSY_CYCLES = 4'd12;
  localparam [TAP_BUSY_W-1:0] TAP_RELEASE_CYCLES = 4'd1;

  localparam [4:0] BUILD_LANES = LANES[4:0];
  localparam [4:0] BUILD_MIN_SYMBOLS = (LANES == 16) ? 5'd14 : 5'd3;
  localparam [7:0] BUILD_STORE_BEATS = `PKD_STORE_BEATS;
  localparam [31:0] ID_VALUE = {`PKD_ID_BLOCK, `PKD_ID_MAJOR, `PKD_ID_MINOR};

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

  // ==========================================================================
  // Access decode
  // ==========================================================================
  wire [         ADDR_W-1:0] word = paddr[`PKD_APB_ADDR_W-1:2];
  wire                       aligned = (paddr[1:0] == 2'b00);
  wire                       is_tap_access = (word == ADDR_TAP_DATA) || (word == ADDR_TAP_CTRL);

  wire                       tap_ctrl_write = pwrite && (word == ADDR_TAP_CTRL);
  wire                       tap_request = (word == ADDR_TAP_DATA) || tap_ctrl_write;
  wire                       step_request = (word == ADDR_FREQ_CTRL) && pwdata[FREQ_STEP_ALIAS];
  wire                       restart_bits = pwdata[SEQ_ENABLE] && pwdata[SEQ_RESTART];
  wire                       restart_request = (word == ADDR_SEQ_CTRL) && restart_bits;
  wire                       unit_request = pwrite && (step_request || restart_request);
  wire                       tap_busy = (tap_busy_reg != {TAP_BUSY_W{1'b0}});

  // Requests to logic held in reset by aresetn are refused without wait states
  wire                       datapath_refused = !aresetn && (tap_request || unit_request);
  wire                       tap_stall = is_tap_access && aresetn && tap_busy;
  wire                       access = psel && penable && !pready_reg;
  wire                       perform = access && !tap_stall;

  // The sequencer's row shift yields to a tap window access of the same cycle.
  // It is not taken while aresetn is low, because the sequencer drops the
  // request at that edge and the shift would reach the bank after the reset.
  wire                       tap_idle = (tap_busy_reg == {TAP_BUSY_W{1'b0}});
  wire                       tap_used = perform && is_tap_access;
  wire                       shift_accept = aresetn && seq_shift_request && tap_idle && !tap_used;

  reg                        mapped;
  reg                        read_only;
  reg  [               31:0] read_value;

  // Unit register blocks
  wire                       counters_hit;
  wire                       counters_read_only;
  wire [               31:0] counters_read_value;
  wire                       irq_hit;
  wire [               31:0] irq_read_value;
  wire                       timing_hit;
  wire                       timing_read_only;
  wire [               31:0] timing_read_value;
  wire                       freq_hit;
  wire                       freq_read_only;
  wire [               31:0] freq_read_value;
  wire                       adapt_hit;
  wire                       adapt_read_only;
  wire [               31:0] adapt_read_value;
  wire                       monitor_hit;
  wire                       monitor_read_only;
  wire [               31:0] monitor_read_value;
  wire                       seq_hit;
  wire                       seq_read_only;
  wire [               31:0] seq_read_value;

  // Datapath status reads as zero while the datapath is in reset
  wire [1:0] status_sync_state = aresetn ? sync_state : 2'd0;
  wire [1:0] status_hypothesis = aresetn ? sync_hypothesis : 2'd0;
  wire [3:0] status_xy_offset = aresetn ? sync_xy_offset : 4'd0;
  wire [`PKD_GEN_W-1:0] status_lock_gen = aresetn ? lock_gen : {`PKD_GEN_W{1'b0}};
  wire status_gains_busy = aresetn && gains_busy;

  always @* begin
    mapped     = 1'b1;
    read_only  = 1'b0;
    read_value = 32'd0;
    case (word)
      ADDR_BUILD: begin
        read_only  = 1'b1;
        read_value = {8'd0, BUILD_STORE_BEATS, 3'd0, BUILD_MIN_SYMBOLS, 3'd0, BUILD_LANES};
      end
      ADDR_ID: begin
        read_only  = 1'b1;
        read_value = ID_VALUE;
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
      default:             mapped = 1'b0;
    endcase

    // A unit block drives zero outside its own words
    mapped = mapped || counters_hit || irq_hit || timing_hit || freq_hit || adapt_hit ||
        monitor_hit || seq_hit;
    read_only = read_only || counters_read_only || timing_read_only || freq_read_only ||
        adapt_read_only || monitor_read_only || seq_read_only;
    read_value = read_value | counters_read_value | irq_read_value | timing_read_value |
        freq_read_value | adapt_read_value | monitor_read_value | seq_read_value;
  end

  wire write_error = pwrite && ((pstrb != 4'b1111) || read_only ||
                     ((word == ADDR_TAP_INDEX) && (pwdata[3:0] == TAP_INVALID)));
  wire error = !mapped || !aligned || write_error || datapath_refused;
  wire write = perform && pwrite && !error;

  // ==========================================================================
  // Next state
  // ==========================================================================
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
    tap_index_next      = tap_index_reg;
    tap_wdata_next      = tap_wdata_reg;
    tap_write_next      = 1'b0;
    bank_reset_next     = 1'b0;
    row_reload_next     = 1'b0;
    row_shift_next      = 1'b0;
    shift_symbols_next  = shift_symbols_reg;
    tap_busy_next       = (tap_busy_reg == {TAP_BUSY_W{1'b0}}) ? tap_busy_reg : tap_busy_reg - 1'b1;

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
        default:             ;
      endcase
    end

    // The tap bank read register is cleared by aresetn, so the window stays
    // busy for the first cycle after the release.
    if (!aresetn) begin
      tap_busy_next = TAP_RELEASE_CYCLES;
    end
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
      tap_index_reg      <= 6'd0;
      tap_wdata_reg      <= 32'd0;
      tap_write_reg      <= 1'b0;
      bank_reset_reg     <= 1'b0;
      row_reload_reg     <= 1'b0;
      row_shift_reg      <= 1'b0;
      shift_symbols_reg  <= 4'd0;
      tap_busy_reg       <= {TAP_BUSY_W{1'b0}};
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
      tap_index_reg      <= tap_index_next;
      tap_wdata_reg      <= tap_wdata_next;
      tap_write_reg      <= tap_write_next;
      bank_reset_reg     <= bank_reset_next;
      row_reload_reg     <= row_reload_next;
      row_shift_reg      <= row_shift_next;
      shift_symbols_reg  <= shift_symbols_next;
      tap_busy_reg       <= tap_busy_next;
    end
  end

  // ==========================================================================
  // Counters and interrupts
  // ==========================================================================
  pkd_ctrl_counters u_counters (
      .clk            (clk),
      .presetn        (presetn),
      .word           (word),
      .write          (write),
      .pwdata         (pwdata),
      .hit            (counters_hit),
      .read_only      (counters_read_only),
      .read_value     (counters_read_value),
      .sync_lof       (sync_lof),
      .sf_discard     (sf_discard),
      .commit_accepted(commit_accepted),
      .commit_refused (commit_refused),
      .store_loss     (store_loss),
      .sf_sent        (sf_sent),
      .seq_restart    (seq_restart),
      .sing_restart   (sing_restart),
      .seq_alias_fix  (seq_alias_fix),
      .pilot_slip     (pilot_slip)
  );

  pkd_ctrl_irq u_irq (
      .clk            (clk),
      .presetn        (presetn),
      .word           (word),
      .write          (write),
      .pwdata         (pwdata),
      .hit            (irq_hit),
      .read_value     (irq_read_value),
      .commit_refused (commit_refused),
      .epoch_flip     (epoch_flip),
      .sync_lof       (sync_lof),
      .sf_discard     (sf_discard),
      .sing_restart   (sing_restart),
      .seq_locked     (seq_locked),
      .seq_timeout    (seq_timeout),
      .store_loss     (store_loss),
      .seq_lock_loss  (seq_lock_loss),
      .commit_accepted(commit_accepted),
      .seq_alias_fix  (seq_alias_fix),
      .irq            (irq)
  );

  // ==========================================================================
  // Unit registers
  // ==========================================================================
  pkd_ctrl_timing u_timing (
      .clk         (clk),
      .aresetn     (aresetn),
      .presetn     (presetn),
      .word        (word),
      .write       (write),
      .pwdata      (pwdata),
      .hit         (timing_hit),
      .read_only   (timing_read_only),
      .read_value  (timing_read_value),
      .tim_enable  (tim_enable),
      .tim_kp_shift(tim_kp_shift),
      .tim_ki_shift(tim_ki_shift),
      .tim_lock    (tim_lock),
      .tim_integral(tim_integral)
  );

  pkd_ctrl_freq u_freq (
      .clk             (clk),
      .aresetn         (aresetn),
      .presetn         (presetn),
      .word            (word),
      .write           (write),
      .pwdata          (pwdata),
      .hit             (freq_hit),
      .read_only       (freq_read_only),
      .read_value      (freq_read_value),
      .freq_acquire    (freq_acquire),
      .freq_loop       (freq_loop),
      .freq_alias      (freq_alias),
      .freq_kp         (freq_kp),
      .freq_ki         (freq_ki),
      .alias_length    (alias_length),
      .alias_threshold (alias_threshold),
      .alias_step      (alias_step),
      .alias_step_down (alias_step_down),
      .nco_step        (nco_step),
      .freq_acq_pending(freq_acq_pending),
      .freq_loop_active(freq_loop_active),
      .freq_acq_done   (freq_acq_done),
      .alias_valid     (alias_valid),
      .alias_false     (alias_false),
      .alias_down      (alias_down),
      .alias_metric    (alias_metric)
  );

  pkd_ctrl_adapt u_adapt (
      .clk       (clk),
      .aresetn   (aresetn),
      .presetn   (presetn),
      .word      (word),
      .write     (write),
      .pwdata    (pwdata),
      .hit       (adapt_hit),
      .read_only (adapt_read_only),
      .read_value(adapt_read_value),
      .eq_ctrl   (eq_ctrl),
      .eq_step   (eq_step),
      .eq_block  (eq_block),
      .eq_sing   (eq_sing),
      .eq_dd_track(eq_dd_track),
      .eq_dd_ref_scale(eq_dd_ref_scale),
      .eq_dd_settle(eq_dd_settle),
      .eq_status (eq_status),
      .eq_conv   (eq_conv),
      .eq_conv_status(eq_conv_status)
  );

  pkd_ctrl_monitor u_monitor (
      .clk              (clk),
      .aresetn          (aresetn),
      .presetn          (presetn),
      .word             (word),
      .write            (write),
      .pwdata           (pwdata),
      .hit              (monitor_hit),
      .read_only        (monitor_read_only),
      .read_value       (monitor_read_value),
      .mon_avg_log2     (mon_avg_log2),
      .n0_feedback      (n0_feedback),
      .mon_snr          (mon_snr),
      .mon_evm_pilot    (mon_evm_pilot),
      .mon_evm_data     (mon_evm_data),
      .mon_count        (mon_count),
      .n0_estimate      (n0_estimate),
      .n0_estimate_valid(n0_estimate_valid)
  );

  pkd_ctrl_seq_fields u_seq_fields (
      .clk              (clk),
      .presetn          (presetn),
      .word             (word),
      .write            (write),
      .pwdata           (pwdata),
      .hit              (seq_hit),
      .read_only        (seq_read_only),
      .read_value       (seq_read_value),
      .seq_enable       (seq_enable),
      .seq_restart_write(seq_restart_write),
      .timeout_settle   (timeout_settle),
      .timeout_cma      (timeout_cma),
      .timeout_rde      (timeout_rde),
      .timeout_fine     (timeout_fine),
      .seq_alias_limit  (seq_alias_limit),
      .seq_shift_request(seq_shift_request),
      .seq_state        (seq_state),
      .seq_freq_done    (seq_freq_done),
      .seq_alias_fixes  (seq_alias_fixes),
      .seq_timer        (seq_timer),
      .seq_frame_timeout(seq_frame_timeout),
      .agc_settled      (agc_settled),
      .cond_gear        (cond_gear)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // pready must fall in the first cycle of presetn, before the reset edge
  assign prdata            = presetn ? prdata_reg : 32'd0;
  assign pready            = presetn && pready_reg;
  assign pslverr           = presetn && pslverr_reg;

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

  assign tap_addr          = {2'b00, tap_index_reg};
  assign tap_wdata         = tap_wdata_reg;
  assign tap_write         = tap_write_reg;
  assign bank_reset        = bank_reset_reg;
  assign row_reload        = row_reload_reg;
  assign row_shift         = row_shift_reg;
  assign row_shift_symbols = shift_symbols_reg;
  assign seq_shift_accept  = shift_accept;

endmodule
