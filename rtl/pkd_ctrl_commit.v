// ============================================================================
// pkd_ctrl_commit.v : commit check, settings banks and epoch
// ============================================================================
`include "pkd_defines.vh"

module pkd_ctrl_commit #(
    parameter LANES = 16
) (
    input wire clk,
    input wire aresetn,
    input wire presetn,

    // Request from the register file
    input wire        commit_write,
    input wire [ 8:0] set_p,
    input wire [11:0] set_m,
    input wire [ 1:0] set_format,
    input wire [ 2:0] set_k,
    input wire [ 1:0] set_em_iter,
    input wire [ 1:0] set_em_cand,
    input wire [ 4:0] set_ma_len,
    input wire [ 3:0] set_eq_taps,
    input wire [23:0] set_pn_var,

    // Datapath status
    input wire       epoch_flip,
    input wire       out_epoch,
    input wire       gains_busy,
    input wire [1:0] sync_state,

    // Banks and epoch
    output wire [`PKD_CFG_W-1:0] cfg_bank0,
    output wire [`PKD_CFG_W-1:0] cfg_bank1,
    output wire                  active_epoch,
    output wire                  commit_pending,
    output wire                  commit_start,
    output wire                  commit_bank,

    // Results for the register file
    output wire       status_held,
    output wire       status_busy,
    output wire [7:0] commit_error,
    output wire       commit_accepted,
    output wire       commit_refused
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam SET_W = 63;
  localparam MIN_SYMBOLS = (LANES == 16) ? 14 : 3;
  localparam STORE_LIMIT = (`PKD_STORE_BEATS - 44) * MIN_SYMBOLS - 31;
  localparam BOOT_HOLD = 8;
  localparam SYNC_LOCK = 2'd2;

  localparam RECIP_W = 18;
  localparam DIV_NUM_W = 22;
  localparam DIV_DEN_W = 9;

  // Set layout inside the request copy
  localparam SET_P_LSB = 0;
  localparam SET_M_LSB = 9;
  localparam SET_FORMAT_LSB = 21;
  localparam SET_K_LSB = 23;
  localparam SET_EM_ITER_LSB = 26;
  localparam SET_EM_CAND_LSB = 28;
  localparam SET_MA_LEN_LSB = 30;
  localparam SET_EQ_TAPS_LSB = 35;
  localparam SET_PN_VAR_LSB = 39;

  // Reset values of the programmed registers
  localparam [8:0] DEFAULT_P = 9'd32;
  localparam [11:0] DEFAULT_M = 12'd64;
  localparam [1:0] DEFAULT_FORMAT = `PKD_FMT_QAM64;
  localparam [2:0] DEFAULT_K = 3'd2;
  localparam [1:0] DEFAULT_EM_ITER = 2'd2;
  localparam [1:0] DEFAULT_EM_CAND = `PKD_CAND_4;
  localparam [4:0] DEFAULT_MA_LEN = 5'd7;
  localparam [3:0] DEFAULT_EQ_TAPS = 4'd15;
  localparam [23:0] DEFAULT_PN_VAR = 24'd2698608;
  localparam [RECIP_W-1:0] DEFAULT_RECIP_P = 18'd65536;

  // Check sequence
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_MULTIPLY = 2'd1;
  localparam [STATE_W-1:0] STATE_DIVIDE = 2'd2;
  localparam [STATE_W-1:0] STATE_APPLY = 2'd3;

  // Error bits
  localparam ERROR_P_RANGE = 0;
  localparam ERROR_K_RANGE = 1;
  localparam ERROR_EM_CAND = 2;
  localparam ERROR_MA_LEN = 3;
  localparam ERROR_EQ_TAPS = 4;
  localparam ERROR_L_RANGE = 5;
  localparam ERROR_L_SHORT = 6;
  localparam ERROR_CAPACITY = 7;

  // ==========================================================================
  // Default set
  // ==========================================================================
  // The bank fields are contiguous from bit 0, FORMAT lowest
  localparam [`PKD_CFG_W-1:0] DEFAULT_SET = {
    DEFAULT_RECIP_P,
    DEFAULT_PN_VAR,
    DEFAULT_EQ_TAPS,
    DEFAULT_MA_LEN,
    DEFAULT_EM_CAND,
    DEFAULT_EM_ITER,
    DEFAULT_K,
    DEFAULT_M,
    DEFAULT_P,
    DEFAULT_FORMAT
  };

  // ==========================================================================
  // Registers
  // ==========================================================================
  // presetn domain
  reg                   request_reg;
  reg                   request_next;
  reg                   renewed_reg;
  reg                   renewed_next;
  reg  [     SET_W-1:0] request_set_reg;
  reg  [     SET_W-1:0] request_set_next;
  reg  [`PKD_CFG_W-1:0] accepted_reg;
  reg  [`PKD_CFG_W-1:0] accepted_next;
  reg  [           7:0] error_reg;
  reg  [           7:0] error_next;

  // Both domains
  reg  [   STATE_W-1:0] state_reg;
  reg  [   STATE_W-1:0] state_next;
  reg                   pending_reg;
  reg                   pending_next;
  reg                   accepted_pulse_reg;
  reg                   accepted_pulse_next;
  reg                   refused_pulse_reg;
  reg                   refused_pulse_next;

  // aresetn domain
  reg  [`PKD_CFG_W-1:0] bank0_reg;
  reg  [`PKD_CFG_W-1:0] bank0_next;
  reg  [`PKD_CFG_W-1:0] bank1_reg;
  reg  [`PKD_CFG_W-1:0] bank1_next;
  reg                   epoch_reg;
  reg                   epoch_next;
  reg                   start_reg;
  reg                   start_next;
  reg                   start_bank_reg;
  reg                   start_bank_next;
  reg  [           3:0] boot_count_reg;
  reg  [           3:0] boot_count_next;

  // Check datapath
  reg  [     SET_W-1:0] check_set_reg;
  reg  [     SET_W-1:0] check_set_next;
  reg  [          11:0] load_new_reg;
  reg  [          11:0] load_new_next;
  reg  [          11:0] load_move_reg;
  reg  [          11:0] load_move_next;
  reg  [          20:0] length_reg;
  reg  [          20:0] length_next;

  // ==========================================================================
  // Set fields
  // ==========================================================================
  wire [           8:0] check_p = check_set_reg[SET_P_LSB+:9];
  wire [          11:0] check_m = check_set_reg[SET_M_LSB+:12];
  wire [           2:0] check_k = check_set_reg[SET_K_LSB+:3];
  wire [           1:0] check_em_cand = check_set_reg[SET_EM_CAND_LSB+:2];
  wire [           4:0] check_ma_len = check_set_reg[SET_MA_LEN_LSB+:5];
  wire [           3:0] check_eq_taps = check_set_reg[SET_EQ_TAPS_LSB+:4];

  wire [           8:0] active_p = epoch_reg ? bank1_reg[`PKD_CFG_P] : bank0_reg[`PKD_CFG_P];
  wire [           2:0] active_k = epoch_reg ? bank1_reg[`PKD_CFG_K] : bank0_reg[`PKD_CFG_K];
  wire [           2:0] active_k_less = (active_k == 3'd0) ? 3'd0 : active_k - 3'd1;

  // ==========================================================================
  // Reciprocal of P
  // ==========================================================================
  wire                  divide_start = (state_reg == STATE_MULTIPLY);
  wire [ DIV_NUM_W-1:0] divide_numer = {1'b1, {(DIV_NUM_W - 1) {1'b0}}} + {14'd0, check_p[8:1]};
  wire                  divide_done;

  // The divider ignores start while busy. It is reset by either reset with the
  // check sequence, to avoid a cancelled division ending in the next check.
  wire                  divide_resetn = aresetn && presetn;

  // Quotient bits above RECIP_W are nonzero only for a P that the check refuses
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  divide_busy;
  wire [ DIV_NUM_W-1:0] divide_quot;
  /* verilator lint_on UNUSEDSIGNAL */

  pkd_seq_div #(
      .NUM_W(DIV_NUM_W),
      .DEN_W(DIV_DEN_W)
  ) u_recip_div (
      .clk    (clk),
      .aresetn(divide_resetn),
      .start  (divide_start),
      .numer  (divide_numer),
      .denom  (check_p),
      .busy   (divide_busy),
      .done   (divide_done),
      .quot   (divide_quot)
  );

  // ==========================================================================
  // Range and capacity rules
  // ==========================================================================
  reg  [ 7:0] check_error;
  wire [11:0] store_load = (load_new_reg > load_move_reg) ? load_new_reg : load_move_reg;
  wire [21:0] length_floor = {13'd0, check_p} + 22'd64;

  always @* begin
    check_error                 = 8'd0;
    check_error[ERROR_P_RANGE]  = (check_p < `PKD_P_MIN) || (check_p > `PKD_P_MAX);
    check_error[ERROR_K_RANGE]  = (check_k < 3'd1) || (check_k > 3'd4);
    check_error[ERROR_EM_CAND]  = (check_em_cand == 2'd3);
    check_error[ERROR_MA_LEN]   = (check_ma_len == 5'd0);
    check_error[ERROR_EQ_TAPS]  = (check_eq_taps < 4'd3) || !check_eq_taps[0];
    check_error[ERROR_L_RANGE]  = (length_reg < 21'd1024) || (length_reg > `PKD_L_MAX);
    check_error[ERROR_L_SHORT]  = ({1'b0, length_reg} < length_floor);
    check_error[ERROR_CAPACITY] = (store_load > STORE_LIMIT);
  end

  // ==========================================================================
  // Accepted set
  // ==========================================================================
  reg [`PKD_CFG_W-1:0] new_set;

  always @* begin
    new_set                   = {`PKD_CFG_W{1'b0}};
    new_set[`PKD_CFG_FORMAT]  = check_set_reg[SET_FORMAT_LSB+:2];
    new_set[`PKD_CFG_P]       = check_p;
    new_set[`PKD_CFG_M]       = check_m;
    new_set[`PKD_CFG_K]       = check_k;
    new_set[`PKD_CFG_EM_ITER] = check_set_reg[SET_EM_ITER_LSB+:2];
    new_set[`PKD_CFG_EM_CAND] = check_em_cand;
    new_set[`PKD_CFG_MA_LEN]  = check_ma_len;
    new_set[`PKD_CFG_EQ_TAPS] = check_eq_taps;
    new_set[`PKD_CFG_PN_VAR]  = check_set_reg[SET_PN_VAR_LSB+:24];
    new_set[`PKD_CFG_RECIP_P] = divide_quot[RECIP_W-1:0];
  end

  // ==========================================================================
  // Commit sequence
  // ==========================================================================
  wire older_epoch_out = (sync_state == SYNC_LOCK) && (out_epoch != epoch_reg);
  wire hold = pending_reg || older_epoch_out || gains_busy || (boot_count_reg != 4'd0);

  always @* begin
    request_next        = request_reg;
    renewed_next        = renewed_reg;
    request_set_next    = request_set_reg;
    accepted_next       = accepted_reg;
    error_next          = error_reg;
    state_next          = state_reg;
    pending_next        = pending_reg;
    accepted_pulse_next = 1'b0;
    refused_pulse_next  = 1'b0;
    bank0_next          = bank0_reg;
    bank1_next          = bank1_reg;
    epoch_next          = epoch_reg;
    start_next          = 1'b0;
    start_bank_next     = start_bank_reg;
    boot_count_next     = (boot_count_reg == 4'd0) ? 4'd0 : boot_count_reg - 4'd1;
    check_set_next      = check_set_reg;
    load_new_next       = load_new_reg;
    load_move_next      = load_move_reg;
    length_next         = length_reg;

    // Epoch flip from frame sync
    if (epoch_flip) begin
      epoch_next   = ~epoch_reg;
      pending_next = 1'b0;
    end

    case (state_reg)
      STATE_IDLE: begin
        // The flag stays set during the check, so that an aresetn in the
        // middle of it leaves the request held for another check.
        if (request_reg && !hold) begin
          renewed_next   = 1'b0;
          check_set_next = request_set_reg;
          state_next     = STATE_MULTIPLY;
        end
      end

      STATE_MULTIPLY: begin
        load_new_next = check_k * check_p;
        load_move_next = {3'd0, active_p} + active_k_less * check_p;
        length_next = check_m * check_p;
        state_next = STATE_DIVIDE;
      end

      STATE_DIVIDE: begin
        if (divide_done) begin
          state_next = STATE_APPLY;
        end
      end

      STATE_APPLY: begin
        // Either reset drops the check here. The banks and commit_start sit
        // in the aresetn domain, so presetn alone would otherwise start a
        // commit that has no pending flag and no accepted set behind it.
        if (!aresetn || !presetn) begin
          state_next = STATE_IDLE;
        end else if (check_error != 8'd0) begin
          request_next       = renewed_reg;
          error_next         = check_error;
          refused_pulse_next = 1'b1;
          state_next         = STATE_IDLE;
        end else if (!gains_busy) begin
          request_next        = renewed_reg;
          error_next          = 8'd0;
          accepted_next       = new_set;
          accepted_pulse_next = 1'b1;
          pending_next        = 1'b1;
          start_next          = 1'b1;
          start_bank_next     = ~epoch_reg;
          if (epoch_reg) begin
            bank0_next = new_set;
          end else begin
            bank1_next = new_set;
          end
          state_next = STATE_IDLE;
        end
      end

      default: state_next = STATE_IDLE;
    endcase

    // A new request replaces a held one
    if (commit_write) begin
      request_next = 1'b1;
      renewed_next = 1'b1;
      request_set_next = {
        set_pn_var,
        set_eq_taps,
        set_ma_len,
        set_em_cand,
        set_em_iter,
        set_k,
        set_format,
        set_m,
        set_p
      };
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================
  // Register side, cleared by presetn only
  always @(posedge clk) begin
    if (!presetn) begin
      request_reg     <= 1'b0;
      renewed_reg     <= 1'b0;
      request_set_reg <= {SET_W{1'b0}};
      accepted_reg    <= DEFAULT_SET;
      error_reg       <= 8'd0;
    end else begin
      request_reg     <= request_next;
      renewed_reg     <= renewed_next;
      request_set_reg <= request_set_next;
      accepted_reg    <= accepted_next;
      error_reg       <= error_next;
    end
  end

  // Check sequence, cleared by either reset
  always @(posedge clk) begin
    if (!presetn || !aresetn) begin
      state_reg          <= STATE_IDLE;
      pending_reg        <= 1'b0;
      accepted_pulse_reg <= 1'b0;
      refused_pulse_reg  <= 1'b0;
    end else begin
      state_reg          <= state_next;
      pending_reg        <= pending_next;
      accepted_pulse_reg <= accepted_pulse_next;
      refused_pulse_reg  <= refused_pulse_next;
    end
  end

  // Banks and epoch, loaded from the last accepted set by aresetn. presetn
  // resets that set in the same cycle, so its reset value is used directly.
  always @(posedge clk) begin
    if (!aresetn) begin
      bank0_reg      <= presetn ? accepted_reg : DEFAULT_SET;
      bank1_reg      <= presetn ? accepted_reg : DEFAULT_SET;
      epoch_reg      <= 1'b0;
      start_reg      <= 1'b0;
      start_bank_reg <= 1'b0;
      boot_count_reg <= BOOT_HOLD[3:0];
    end else begin
      bank0_reg      <= bank0_next;
      bank1_reg      <= bank1_next;
      epoch_reg      <= epoch_next;
      start_reg      <= start_next;
      start_bank_reg <= start_bank_next;
      boot_count_reg <= boot_count_next;
    end
  end

  always @(posedge clk) begin
    check_set_reg <= check_set_next;
    load_new_reg  <= load_new_next;
    load_move_reg <= load_move_next;
    length_reg    <= length_next;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign cfg_bank0       = bank0_reg;
  assign cfg_bank1       = bank1_reg;
  assign active_epoch    = epoch_reg;
  assign commit_pending  = pending_reg;
  assign commit_start    = start_reg;
  assign commit_bank     = start_bank_reg;
  assign status_held     = request_reg && ((state_reg == STATE_IDLE) || renewed_reg);
  assign status_busy     = request_reg || (state_reg != STATE_IDLE) || pending_reg;
  assign commit_error    = error_reg;
  assign commit_accepted = accepted_pulse_reg;
  assign commit_refused  = refused_pulse_reg;

endmodule
