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

    // Timing loop
    output wire        tim_enable,
    output wire [ 4:0] tim_kp_shift,
    output wire [ 4:0] tim_ki_shift,
    input  wire        tim_lock,
    input  wire [15:0] tim_integral,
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

    // Tap window
    output wire [ 7:0] tap_addr,
    output wire [31:0] tap_wdata,
    output wire        tap_write,
    input  wire [31:0] tap_rdata,
    output wire        row_shift,
    output wire [ 3:0] row_shift_symbols,
    output wire        row_reload,
    output wire        bank_reset,

    // Events and status
    input wire                  epoch_flip,
    input wire                  sync_lof,
    input wire                  sf_discard,
    input wire [           1:0] store_loss,
    input wire [           1:0] sync_state,
    input wire [           1:0] sync_hypothesis,
    input wire [           3:0] sync_xy_offset,
    input wire [`PKD_GEN_W-1:0] lock_gen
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
  localparam [ADDR_W-1:0] ADDR_SEQ_FIRST = 10'h030;
  localparam [ADDR_W-1:0] ADDR_SEQ_LAST = 10'h035;
  localparam [ADDR_W-1:0] ADDR_TIM_LOOP = 10'h038;
  localparam [ADDR_W-1:0] ADDR_TIM_STATUS = 10'h039;
  localparam [ADDR_W-1:0] ADDR_FREQ_CTRL = 10'h03C;
  localparam [ADDR_W-1:0] ADDR_FREQ_LOOP = 10'h03D;
  localparam [ADDR_W-1:0] ADDR_FREQ_STATUS = 10'h03E;
  localparam [ADDR_W-1:0] ADDR_ALIAS_STATUS = 10'h03F;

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
  localparam [31:0] RESET_TIM_LOOP = 32'h000D_0100;
  localparam [31:0] RESET_FREQ_CTRL = 32'h0000_2A00;
  localparam [31:0] RESET_FREQ_LOOP = 32'h0000_0600;

  localparam [31:0] MASK_CFG_FRAME = 32'h0FFF_01FF;
  localparam [31:0] MASK_CFG_MODE = 32'h0F1F_3373;
  localparam [31:0] MASK_24 = 32'h00FF_FFFF;
  localparam [31:0] MASK_16 = 32'h0000_FFFF;
  localparam [31:0] MASK_COND_CTRL = 32'h03FF_FFF7;
  localparam [31:0] MASK_SYNC_CTRL = 32'h000F_1F01;
  localparam [31:0] MASK_TIM_LOOP = 32'h001F_1F01;
  localparam [31:0] MASK_FREQ_CTRL = 32'h0000_FF27;
  localparam [31:0] MASK_FREQ_LOOP = 32'h0000_0F0F;
  localparam FREQ_STEP_ALIAS = 4;

  localparam IRQ_W = 8;
  localparam IRQ_COMMIT_REFUSED = 0;
  localparam IRQ_EPOCH_FLIP = 1;
  localparam IRQ_LOSS_OF_FRAME = 2;
  localparam IRQ_SF_DISCARD = 3;
  localparam IRQ_STORE_LOSS = 7;
  // Bits 4 to 6 are held for the acquisition functions
  localparam [IRQ_W-1:0] IRQ_MASK = 8'h8F;

  localparam COUNT_W = 32;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam CLEAR_W = 5;
  localparam LOSS_W = 2;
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

  // ==========================================================================
  // Access decode
  // ==========================================================================
  wire [         ADDR_W-1:0] word = paddr[`PKD_APB_ADDR_W-1:2];
  wire                       aligned = (paddr[1:0] == 2'b00);
  wire                       is_tap_access = (word == ADDR_TAP_DATA) || (word == ADDR_TAP_CTRL);
  wire                       tap_stall = is_tap_access && (tap_busy_reg != {TAP_BUSY_W{1'b0}});
  wire                       access = psel && penable && !pready_reg;
  wire                       perform = access && !tap_stall;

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
  reg  [                7:0] alias_count_reg;
  reg                        alias_false_reg;
  reg                        alias_down_reg;
  reg  [               15:0] alias_metric_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      acq_count_reg    <= 4'd0;
      alias_count_reg  <= 8'd0;
      alias_false_reg  <= 1'b0;
      alias_down_reg   <= 1'b0;
      alias_metric_reg <= 16'd0;
    end else begin
      if (freq_acq_done) begin
        acq_count_reg <= acq_count_reg + 1'b1;
      end
      if (alias_valid) begin
        alias_count_reg  <= alias_count_reg + 1'b1;
        alias_false_reg  <= alias_false;
        alias_down_reg   <= alias_down;
        alias_metric_reg <= alias_metric;
      end
    end
  end

  wire [31:0] status_freq = aresetn ?
      {acq_count_reg, 2'd0, freq_loop_active, freq_acq_pending, nco_step} : 32'd0;
  wire [31:0] status_alias = aresetn ?
      {alias_metric_reg, alias_count_reg, 6'd0, alias_down_reg, alias_false_reg} : 32'd0;

  // Datapath status reads as zero while the datapath is in reset
  wire [                1:0] status_sync_state = aresetn ? sync_state : 2'd0;
  wire [                1:0] status_hypothesis = aresetn ? sync_hypothesis : 2'd0;
  wire [                3:0] status_xy_offset = aresetn ? sync_xy_offset : 4'd0;
  wire [     `PKD_GEN_W-1:0] status_lock_gen = aresetn ? lock_gen : {`PKD_GEN_W{1'b0}};
  wire                       status_gains_busy = aresetn && gains_busy;
  wire                       status_tim_lock = aresetn && tim_lock;
  wire [               15:0] status_tim_integral = aresetn ? tim_integral : 16'd0;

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
      ADDR_IRQ_ENABLE:     read_value = {24'd0, irq_enable_reg};
      ADDR_IRQ_STATUS:     read_value = {24'd0, irq_status_reg};
      ADDR_LOF_COUNT: begin
        read_only  = 1'b1;
        read_value = lof_count_reg;
      end
      ADDR_DISCARD_COUNT: begin
        read_only  = 1'b1;
        read_value = discard_count_reg;
      end
      ADDR_ACCEPT_COUNT: begin
        read_only  = 1'b1;
        read_value = accept_count_reg;
      end
      ADDR_REFUSE_COUNT: begin
        read_only  = 1'b1;
        read_value = refuse_count_reg;
      end
      ADDR_LOSS_COUNT: begin
        read_only  = 1'b1;
        read_value = loss_count_reg;
      end
      ADDR_COUNTER_CLEAR:  read_value = 32'd0;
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
      default: begin
        // Sequencer registers are reserved and read as zero
        mapped = (word >= ADDR_SEQ_FIRST) && (word <= ADDR_SEQ_LAST);
      end
    endcase
  end

  wire write_error = pwrite && ((pstrb != 4'b1111) || read_only ||
                     ((word == ADDR_TAP_INDEX) && (pwdata[3:0] == TAP_INVALID)));
  wire error = !mapped || !aligned || write_error;
  wire write = perform && pwrite && !error;

  // ==========================================================================
  // Counters
  // ==========================================================================
  function [COUNT_W-1:0] count_step;
    input [COUNT_W-1:0] count;
    input clear;
    input event_in;
    begin
      if (clear) begin
        count_step = event_in ? {{(COUNT_W - 1) {1'b0}}, 1'b1} : {COUNT_W{1'b0}};
      end else if (event_in && (count != COUNT_MAX)) begin
        count_step = count + 1'b1;
      end else begin
        count_step = count;
      end
    end
  endfunction

  // Store losses can bring two rows in one cycle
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
    irq_events[IRQ_STORE_LOSS]     = (store_loss != {LOSS_W{1'b0}});
  end

  wire [CLEAR_W-1:0] clear_bits = (write && (word == ADDR_COUNTER_CLEAR)) ?
      pwdata[CLEAR_W-1:0] : {CLEAR_W{1'b0}};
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
    tim_loop_next       = tim_loop_reg;
    freq_ctrl_next      = freq_ctrl_reg;
    freq_loop_next      = freq_loop_reg;
    alias_step_next     = 1'b0;
    tap_index_next      = tap_index_reg;
    tap_wdata_next      = tap_wdata_reg;
    tap_write_next      = 1'b0;
    bank_reset_next     = 1'b0;
    row_reload_next     = 1'b0;
    row_shift_next      = 1'b0;
    shift_symbols_next  = shift_symbols_reg;
    tap_busy_next       = (tap_busy_reg == {TAP_BUSY_W{1'b0}}) ? tap_busy_reg : tap_busy_reg - 1'b1;
    irq_enable_next     = irq_enable_reg;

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
        ADDR_IRQ_ENABLE:     irq_enable_next = pwdata[IRQ_W-1:0] & IRQ_MASK;
        ADDR_TIM_LOOP:       tim_loop_next = pwdata & MASK_TIM_LOOP;
        default:             ;
      endcase
    end

    // Interrupts, where an event wins over a clear in the same cycle
    irq_status_next    = (irq_status_reg & ~w1c_bits) | irq_events;
    irq_next           = |(irq_status_reg & irq_enable_reg);

    lof_count_next     = count_step(lof_count_reg, clear_bits[0], sync_lof);
    discard_count_next = count_step(discard_count_reg, clear_bits[1], sf_discard);
    accept_count_next  = count_step(accept_count_reg, clear_bits[2], commit_accepted);
    refuse_count_next  = count_step(refuse_count_reg, clear_bits[3], commit_refused);
    loss_count_next    = count_add(loss_count_reg, clear_bits[4], store_loss);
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
      tim_loop_reg       <= RESET_TIM_LOOP;
      freq_ctrl_reg      <= RESET_FREQ_CTRL;
      freq_loop_reg      <= RESET_FREQ_LOOP;
      alias_step_reg     <= 1'b0;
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
      tim_loop_reg       <= tim_loop_next;
      freq_ctrl_reg      <= freq_ctrl_next;
      freq_loop_reg      <= freq_loop_next;
      alias_step_reg     <= alias_step_next;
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

  assign tap_addr          = {2'b00, tap_index_reg};
  assign tap_wdata         = tap_wdata_reg;
  assign tap_write         = tap_write_reg;
  assign bank_reset        = bank_reset_reg;
  assign row_reload        = row_reload_reg;
  assign row_shift         = row_shift_reg;
  assign row_shift_symbols = shift_symbols_reg;

endmodule
