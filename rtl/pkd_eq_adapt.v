// ============================================================================
// pkd_eq_adapt.v : equalizer tap bank and its operations
// ============================================================================
`include "pkd_defines.vh"

module pkd_eq_adapt #(
    parameter LANES = 16
) (
    input  wire                                      clk,
    input  wire                                      aresetn,
    // Only the tap count and the format are read from the settings bank.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                    `PKD_CFG_W-1:0] cfg_active,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                               7:0] tap_addr,
    input  wire [                              31:0] tap_wdata,
    input  wire                                      tap_write,
    output wire [                              31:0] tap_rdata,
    input  wire                                      row_shift,
    input  wire [                               3:0] row_shift_symbols,
    input  wire                                      row_reload,
    input  wire                                      bank_reset,
    output wire [4*`PKD_MAX_TAPS*`PKD_TAP_CPX_W-1:0] taps,
    output wire                                      taps_load,
    input  wire                                      s_valid,
    input  wire [                `PKD_MAX_LANES-1:0] s_lane_valid,
    input  wire [                   `PKD_LANE_W-1:0] s_head_lane,
    input  wire [                      80*LANES-1:0] s_data,
    input  wire                                      y_valid,
    input  wire [`PKD_POLS*LANES*`PKD_SYM_CPX_W-1:0] y_data,
    input  wire [                               2:0] seq_state,
    input  wire                                      seq_restart,
    input  wire                                      seq_eq_restart,
    // The gaps between the register fields are carried but not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                `PKD_EQ_CTRL_W-1:0] eq_ctrl,
    input  wire [                `PKD_EQ_STEP_W-1:0] eq_step,
    input  wire [               `PKD_EQ_BLOCK_W-1:0] eq_block,
    input  wire [                `PKD_EQ_SING_W-1:0] eq_sing,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                `PKD_EQ_CONV_W-1:0] eq_conv,
    input  wire [                               4:0] eq_dd_track,
    input  wire [                               7:0] eq_dd_settle,
    output wire [                              31:0] eq_status,
    output wire [                              31:0] eq_conv_status,
    output wire                                      eq_converged,
    input  wire                                      sync_same_training,
    output wire                                      sing_restart,
    input  wire                                      dd_valid,
    input  wire                                      dd_pilot,
    input  wire [           `PKD_EQ_ERROR_BUS_W-1:0] dd_error,
    input  wire [                 `PKD_EQ_REG_W-1:0] dd_regressor,
    input  wire                                      st_valid,
    input  wire [                    `PKD_TAG_W-1:0] st_tag,
    output wire                                      st_reg_valid,
    output wire [                 `PKD_EQ_REG_W-1:0] st_regressor
);

  // --------------------------------------------------------------------------
  // Widths and constants
  // --------------------------------------------------------------------------
  localparam TAPS = `PKD_MAX_TAPS;
  localparam TAP_W = `PKD_TAP_W;
  localparam TAP_CPX_W = `PKD_TAP_CPX_W;
  localparam FILTERS = 4;
  localparam BANK_TAPS = FILTERS * TAPS;
  localparam TAPS_BUS_W = BANK_TAPS * TAP_CPX_W;
  localparam ROW_W = 2 * TAPS * TAP_CPX_W;
  localparam CENTRE = (TAPS - 1) / 2;
  localparam COUNT_W = 4;

  // Filter numbers, (o * 2 + i)
  localparam FILTER_XX = 0;
  localparam FILTER_XY = 1;
  localparam FILTER_YX = 2;
  localparam FILTER_YY = 3;

  // Register window address fields
  localparam ADDR_TAP_MSB = 3;
  localparam ADDR_INPUT = 4;
  localparam ADDR_OUTPUT = 5;

  // Centroid arithmetic
  localparam SQUARE_W = 2 * TAP_W;
  localparam ENERGY_SHIFT = 10;
  localparam ENERGY_SUM_W = SQUARE_W + 2;
  localparam ENERGY_W = ENERGY_SUM_W - ENERGY_SHIFT;
  localparam WEIGHTED_W = ENERGY_W + 4;
  localparam TOTAL_W = 32;
  localparam THRESHOLDS = TAPS - 1;

  localparam signed [TAP_W-1:0] TAP_MAX = {1'b0, {(TAP_W - 1) {1'b1}}};
  localparam signed [TAP_W-1:0] TAP_MIN = {1'b1, {(TAP_W - 1) {1'b0}}};
  localparam [TAP_CPX_W-1:0] TAP_ONE = 32'd16384;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  // Negation that maps the most negative value to the most positive one
  function [TAP_W-1:0] negate_sat;
    input [TAP_W-1:0] value;
    begin
      if (value == TAP_MIN) begin
        negate_sat = TAP_MAX;
      end else begin
        negate_sat = ~value + 1'b1;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Request registers
  // --------------------------------------------------------------------------
  reg                 req_write_reg;
  reg [          7:0] req_addr_reg;
  reg [TAP_CPX_W-1:0] req_wdata_reg;
  reg                 req_shift_reg;
  reg [          3:0] req_shift_symbols_reg;
  reg                 req_reset_reg;
  reg                 req_restart_reg;
  reg                 req_reload_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      req_write_reg         <= 1'b0;
      req_addr_reg          <= 8'd0;
      req_wdata_reg         <= {TAP_CPX_W{1'b0}};
      req_shift_reg         <= 1'b0;
      req_shift_symbols_reg <= 4'd0;
      req_reset_reg         <= 1'b0;
      req_restart_reg       <= 1'b0;
      req_reload_reg        <= 1'b0;
    end else begin
      req_write_reg         <= tap_write;
      req_addr_reg          <= tap_addr;
      req_wdata_reg         <= tap_wdata;
      req_shift_reg         <= row_shift;
      req_shift_symbols_reg <= row_shift_symbols;
      req_reset_reg         <= bank_reset;
      req_restart_reg       <= seq_restart || seq_eq_restart;
      req_reload_reg        <= row_reload;
    end
  end

  // --------------------------------------------------------------------------
  // Effective mode
  // --------------------------------------------------------------------------
  localparam MODE_W = `PKD_EQ_MODE_W;
  localparam [MODE_W-1:0] MODE_FROZEN = `PKD_EQ_MODE_FROZEN;
  localparam [MODE_W-1:0] MODE_CMA = `PKD_EQ_MODE_CMA;
  localparam [MODE_W-1:0] MODE_RDE = `PKD_EQ_MODE_RDE;
  localparam [MODE_W-1:0] MODE_DD = `PKD_EQ_MODE_DD;

  localparam [2:0] SEQ_CMA = 3'd1;
  localparam [2:0] SEQ_RDE = 3'd2;
  localparam [2:0] SEQ_FRAME = 3'd3;
  localparam [2:0] SEQ_FINE = 3'd4;
  localparam [2:0] SEQ_LOCKED = 3'd5;

  reg [MODE_W-1:0] mode_next;
  reg [MODE_W-1:0] mode_reg;
  reg [MODE_W-1:0] mode_prev_reg;

  always @* begin
    if (eq_ctrl[`PKD_EQ_CTRL_FREEZE]) begin
      mode_next = MODE_FROZEN;
    end else if (eq_ctrl[`PKD_EQ_CTRL_MODE] != 2'd0) begin
      mode_next = eq_ctrl[`PKD_EQ_CTRL_MODE];
    end else begin
      case (seq_state)
        SEQ_CMA:                      mode_next = MODE_CMA;
        SEQ_RDE, SEQ_FRAME, SEQ_FINE: mode_next = MODE_RDE;
        SEQ_LOCKED:                   mode_next = MODE_DD;
        default:                      mode_next = MODE_FROZEN;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      mode_reg      <= MODE_FROZEN;
      mode_prev_reg <= MODE_FROZEN;
    end else begin
      mode_reg      <= mode_next;
      mode_prev_reg <= mode_reg;
    end
  end

  wire clear = req_reset_reg || req_restart_reg || (mode_reg != mode_prev_reg);

  // --------------------------------------------------------------------------
  // Blind terms
  // --------------------------------------------------------------------------
  wire                                blind_valid;
  wire [                 MODE_W-1:0] blind_mode;
  wire [                        15:0] blind_cost;
  wire                                blind_valid_next;
  wire [                 MODE_W-1:0] blind_mode_next;
  wire [    `PKD_EQ_ERROR_BUS_W-1:0] blind_error_next;
  wire [          `PKD_EQ_REG_W-1:0] blind_regressor_next;
  wire [         `PKD_MAX_LANES-1:0] out_lane_valid;
  wire [            `PKD_LANE_W-1:0] out_head_lane;
  wire [            `PKD_LANE_W-1:0] out_lane;
  wire                                out_stat;
  wire [                 MODE_W-1:0] out_mode;
  wire                                q_valid;
  wire [         `PKD_MAX_LANES-1:0] q_lane_valid;
  wire [            `PKD_LANE_W-1:0] q_head_lane;
  wire [LANES*8*`PKD_EQ_REG_PART_W-1:0] q_data;

  pkd_eq_blind #(
      .LANES(LANES)
  ) u_blind (
      .clk           (clk),
      .aresetn       (aresetn),
      .s_valid       (s_valid),
      .s_lane_valid  (s_lane_valid),
      .s_head_lane   (s_head_lane),
      .s_data        (s_data),
      .y_data        (y_data),
      .mode          (mode_reg),
      .sing_enable   (eq_sing[`PKD_EQ_SING_ENABLE]),
      .format        (cfg_active[`PKD_CFG_FORMAT]),
      .term_valid         (blind_valid),
      .term_mode          (blind_mode),
      .term_cost          (blind_cost),
      .term_valid_next    (blind_valid_next),
      .term_mode_next     (blind_mode_next),
      .term_error_next    (blind_error_next),
      .term_regressor_next(blind_regressor_next),
      .out_lane_valid     (out_lane_valid),
      .out_head_lane      (out_head_lane),
      .out_lane           (out_lane),
      .out_stat           (out_stat),
      .out_mode           (out_mode),
      .q_valid            (q_valid),
      .q_lane_valid       (q_lane_valid),
      .q_head_lane        (q_head_lane),
      .q_data             (q_data)
  );

  // --------------------------------------------------------------------------
  // Regressor for the store
  // --------------------------------------------------------------------------
  pkd_eq_store_reg #(
      .LANES(LANES)
  ) u_store_reg (
      .clk         (clk),
      .aresetn     (aresetn),
      .q_valid     (q_valid),
      .q_lane_valid(q_lane_valid),
      .q_head_lane (q_head_lane),
      .q_data      (q_data),
      .st_valid    (st_valid),
      .st_tag      (st_tag),
      .st_reg_valid(st_reg_valid),
      .st_regressor(st_regressor)
  );

  // --------------------------------------------------------------------------
  // Decision-directed and pilot terms
  // --------------------------------------------------------------------------
  localparam ERROR_W = `PKD_EQ_ERROR_W;

  // Pilot error weighted by 2^G and saturated
  function [ERROR_W-1:0] pilot_weight;
    input [ERROR_W-1:0] value;
    input [1:0] gain;
    reg signed [ERROR_W+2:0] widened;
    begin
      widened = $signed({{3{value[ERROR_W-1]}}, value}) <<< gain;
      if (widened > $signed({3'b000, 1'b0, {(ERROR_W - 1) {1'b1}}})) begin
        pilot_weight = {1'b0, {(ERROR_W - 1) {1'b1}}};
      end else if (widened < $signed({3'b111, 1'b1, {(ERROR_W - 1) {1'b0}}})) begin
        pilot_weight = {1'b1, {(ERROR_W - 1) {1'b0}}};
      end else begin
        pilot_weight = widened[ERROR_W-1:0];
      end
    end
  endfunction

  wire [1:0] pilot_gain = dd_pilot ? eq_step[`PKD_EQ_STEP_PILOT] : 2'd0;
  wire [`PKD_EQ_ERROR_BUS_W-1:0] dd_weighted = {
    pilot_weight(dd_error[4*ERROR_W-1:3*ERROR_W], pilot_gain),
    pilot_weight(dd_error[3*ERROR_W-1:2*ERROR_W], pilot_gain),
    pilot_weight(dd_error[2*ERROR_W-1:ERROR_W], pilot_gain),
    pilot_weight(dd_error[ERROR_W-1:0], pilot_gain)
  };

  // --------------------------------------------------------------------------
  // Term register
  // --------------------------------------------------------------------------
  // A DD term takes the gradient input only in DD, where no blind term is
  // formed, so the two meet only across a mode change. The choice is made in
  // front of the register because its select reaches several hundred loads,
  // which would otherwise delay the gradient products.
  wire dd_take = dd_valid && (mode_reg == MODE_DD);

  reg                           term_valid_reg;
  reg [             MODE_W-1:0] term_mode_reg;
  reg [`PKD_EQ_ERROR_BUS_W-1:0] term_error_reg;
  reg [      `PKD_EQ_REG_W-1:0] term_regressor_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      term_valid_reg <= 1'b0;
    end else begin
      term_valid_reg <= dd_take || blind_valid_next;
    end
  end

  always @(posedge clk) begin
    if (dd_take) begin
      term_mode_reg      <= MODE_DD;
      term_error_reg     <= dd_weighted;
      term_regressor_reg <= dd_regressor;
    end else begin
      term_mode_reg      <= blind_mode_next;
      term_error_reg     <= blind_error_next;
      term_regressor_reg <= blind_regressor_next;
    end
  end

  // --------------------------------------------------------------------------
  // Gradient and steps
  // --------------------------------------------------------------------------
  localparam DELTA_W = `PKD_EQ_DELTA_W;

  wire                                  delta_valid;
  wire [4*`PKD_MAX_TAPS*2*DELTA_W-1:0] delta;

  pkd_eq_gradient u_gradient (
      .clk           (clk),
      .aresetn       (aresetn),
      .term_valid    (term_valid_reg),
      .term_mode     (term_mode_reg),
      .term_error    (term_error_reg),
      .term_regressor(term_regressor_reg),
      .mode          (mode_reg),
      .clear         (clear),
      .block_length  (eq_block),
      .shift_cma     (eq_step[`PKD_EQ_STEP_CMA]),
      .shift_rde     (eq_step[`PKD_EQ_STEP_RDE]),
      .shift_dd      (eq_step[`PKD_EQ_STEP_DD]),
      .track_shift   (eq_dd_track),
      .settle_blocks (eq_dd_settle),
      .delta_valid   (delta_valid),
      .delta         (delta)
  );

  // --------------------------------------------------------------------------
  // Convergence measure
  // --------------------------------------------------------------------------
  pkd_eq_conv u_conv (
      .clk        (clk),
      .aresetn    (aresetn),
      .term_valid (blind_valid),
      .term_mode  (blind_mode),
      .term_cost  (blind_cost),
      .mode       (mode_reg),
      .clear      (clear),
      .conv_ctrl  (eq_conv),
      .conv_status(eq_conv_status),
      .converged  (eq_converged)
  );

  // --------------------------------------------------------------------------
  // Singularity detector
  // --------------------------------------------------------------------------
  wire       sing_detect;
  wire [3:0] sing_lag;
  wire       sing_rule;

  pkd_eq_sing #(
      .LANES(LANES)
  ) u_sing (
      .clk            (clk),
      .aresetn        (aresetn),
      .in_valid       (y_valid),
      .in_lane_valid  (out_lane_valid),
      .in_head_lane   (out_head_lane),
      .in_data        (y_data),
      .in_lane        (out_lane),
      .in_stat        (out_stat),
      .in_mode        (out_mode),
      .mode           (mode_reg),
      .clear          (clear),
      .log_terms      (eq_sing[`PKD_EQ_SING_LOG]),
      .threshold      (eq_sing[`PKD_EQ_SING_THRESHOLD]),
      .training_enable(eq_sing[`PKD_EQ_SING_TRAINING]),
      .training_match (sync_same_training),
      .detect         (sing_detect),
      .detect_lag     (sing_lag),
      .detect_rule    (sing_rule)
  );

  // --------------------------------------------------------------------------
  // Bank register
  // --------------------------------------------------------------------------
  // Every tap part carries FRAC_W guard bits below it. The pair {tap, guard}
  // holds the accumulated tap plus half a tap LSB, so the tap on the bus is
  // the accumulator rounded to 16 bits. Writes, row operations and resets set
  // the guard bits to one half, which leaves the tap exactly as written.
  localparam FRAC_W = `PKD_EQ_TAP_FRAC_W;
  localparam PARTS = 2 * BANK_TAPS;
  localparam FRACS_W = PARTS * FRAC_W;
  localparam [FRAC_W-1:0] FRAC_HALF = {1'b1, {(FRAC_W - 1) {1'b0}}};
  localparam [FRACS_W-1:0] FRACS_RESET = {PARTS{FRAC_HALF}};

  reg [TAPS_BUS_W-1:0] bank_reg;
  reg [TAPS_BUS_W-1:0] bank_next;
  reg [   FRACS_W-1:0] frac_reg;
  reg [   FRACS_W-1:0] frac_next;
  reg                  taps_load_reg;
  reg                  taps_load_next;

  localparam [TAPS_BUS_W-1:0] BANK_RESET =
      ({{(TAPS_BUS_W - TAP_CPX_W) {1'b0}}, TAP_ONE} << ((FILTER_XX * TAPS + CENTRE) * TAP_CPX_W)) |
      ({{(TAPS_BUS_W - TAP_CPX_W) {1'b0}}, TAP_ONE} << ((FILTER_YY * TAPS + CENTRE) * TAP_CPX_W));

  // --------------------------------------------------------------------------
  // Tap window
  // --------------------------------------------------------------------------
  wire [COUNT_W-1:0] tap_count = cfg_active[`PKD_CFG_EQ_TAPS];
  wire [COUNT_W-1:0] half_span = (tap_count - 1'b1) >> 1;
  reg  [COUNT_W-1:0] tap_count_prev_reg;
  reg  [   TAPS-1:0] window_mask;

  integer mask_index;

  always @* begin
    for (mask_index = 0; mask_index < TAPS; mask_index = mask_index + 1) begin
      window_mask[mask_index] = ({1'b0, mask_index[COUNT_W-1:0]} + {1'b0, half_span} >= CENTRE) &&
          ({1'b0, mask_index[COUNT_W-1:0]} <= CENTRE + {1'b0, half_span});
    end
  end

  // Follow the count through reset too, so that leaving reset is no change.
  always @(posedge clk) begin
    tap_count_prev_reg <= tap_count;
  end


  wire window_changed = (tap_count != tap_count_prev_reg);

  // --------------------------------------------------------------------------
  // Row shift
  // --------------------------------------------------------------------------
  // New tap k of the second row is old tap k + 2n. Each row is read from a
  // copy with SHIFT_PAD zero taps below it and zeros above, so that a source
  // outside the row reads zero and every index stays inside the copy.
  localparam SHIFT_PAD = 16;
  localparam PADDED_TAPS = 64;
  localparam PADDED_W = PADDED_TAPS * TAP_CPX_W;
  localparam PADDED_INDEX_W = 6;

  wire [PADDED_W-1:0] padded[0:FILTERS-1];

  genvar filter;

  generate
    for (filter = 0; filter < FILTERS; filter = filter + 1) begin : g_padded_bank
      assign padded[filter] = {
        {((PADDED_TAPS - SHIFT_PAD - TAPS) * TAP_CPX_W) {1'b0}},
        bank_reg[filter*TAPS*TAP_CPX_W+:TAPS*TAP_CPX_W],
        {(SHIFT_PAD * TAP_CPX_W) {1'b0}}
      };
    end
  endgenerate
  wire [PADDED_INDEX_W-1:0] shift_offset = {
    {(PADDED_INDEX_W - 5) {req_shift_symbols_reg[3]}}, req_shift_symbols_reg, 1'b0
  };

  reg [ROW_W-1:0] shifted_row;
  reg [PADDED_INDEX_W-1:0] shift_source;

  integer shift_index;

  always @* begin
    for (shift_index = 0; shift_index < TAPS; shift_index = shift_index + 1) begin
      shift_source = shift_index[PADDED_INDEX_W-1:0] + SHIFT_PAD[PADDED_INDEX_W-1:0] + shift_offset;
      shifted_row[shift_index*TAP_CPX_W+:TAP_CPX_W] =
          padded[FILTER_YX][shift_source*TAP_CPX_W+:TAP_CPX_W];
      shifted_row[(TAPS+shift_index)*TAP_CPX_W+:TAP_CPX_W] =
          padded[FILTER_YY][shift_source*TAP_CPX_W+:TAP_CPX_W];
    end
  end

  // --------------------------------------------------------------------------
  // Reload: request pipeline
  // --------------------------------------------------------------------------
  localparam RELOAD_STAGES = 8;

  // Reload position in the centroid pipeline
  reg [RELOAD_STAGES-1:0] reload_pipe_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      reload_pipe_reg <= {RELOAD_STAGES{1'b0}};
    end else begin
      reload_pipe_reg <= {reload_pipe_reg[RELOAD_STAGES-2:0], req_reload_reg || sing_detect};
    end
  end

  wire reload_done = reload_pipe_reg[RELOAD_STAGES-1];

  // Reloads started by the singularity detector
  reg [RELOAD_STAGES-1:0] sing_pipe_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      sing_pipe_reg <= {RELOAD_STAGES{1'b0}};
    end else begin
      sing_pipe_reg <= {sing_pipe_reg[RELOAD_STAGES-2:0], sing_detect};
    end
  end

  // --------------------------------------------------------------------------
  // Reload: tap energies
  // --------------------------------------------------------------------------
  genvar tap;
  genvar part;

  // First row parts, in bank order: hxx I, hxx Q, ..., hxy I, hxy Q
  reg [SQUARE_W-1:0] square_reg[0:4*TAPS-1];

  generate
    for (part = 0; part < 4 * TAPS; part = part + 1) begin : g_square
      wire signed [TAP_W-1:0] value = bank_reg[part*TAP_W+:TAP_W];

      always @(posedge clk) begin
        square_reg[part] <= value * value;
      end
    end
  endgenerate

  // Energy of each tap position over hxx and hxy
  reg [  ENERGY_W-1:0] energy_reg     [0:TAPS-1];
  reg [  ENERGY_W-1:0] energy_copy_reg[0:TAPS-1];
  reg [WEIGHTED_W-1:0] weighted_reg   [0:TAPS-1];

  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_energy
      wire [ENERGY_SUM_W-1:0] first_pair =
          {2'b00, square_reg[2*tap]} + {2'b00, square_reg[2*tap+1]};
      wire [ENERGY_SUM_W-1:0] second_pair =
          {2'b00, square_reg[2*(TAPS+tap)]} + {2'b00, square_reg[2*(TAPS+tap)+1]};
      // The low bits are dropped by the energy scaling.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ENERGY_SUM_W-1:0] energy_sum = first_pair + second_pair;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [3:0] weight = tap;

      always @(posedge clk) begin
        energy_reg[tap]      <= energy_sum[ENERGY_SUM_W-1:ENERGY_SHIFT];
        energy_copy_reg[tap] <= energy_reg[tap];
        weighted_reg[tap]    <= energy_reg[tap] * weight;
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Reload: energy sums
  // --------------------------------------------------------------------------
  // Sixteen entries, the last zero, in four groups of four
  localparam GROUPS = 4;

  wire [TOTAL_W-1:0] energy_padded[0:4*GROUPS-1];
  wire [TOTAL_W-1:0] weighted_padded[0:4*GROUPS-1];
  reg [TOTAL_W-1:0] energy_part_reg[0:GROUPS-1];
  reg [TOTAL_W-1:0] weight_part_reg[0:GROUPS-1];
  reg [TOTAL_W-1:0] energy_total_reg;
  // W stays below 2^31, so doubling it drops no set bit.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [TOTAL_W-1:0] weight_total_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (tap = 0; tap < 4 * GROUPS; tap = tap + 1) begin : g_padded
      if (tap < TAPS) begin : g_used
        assign energy_padded[tap]   = {{(TOTAL_W - ENERGY_W) {1'b0}}, energy_copy_reg[tap]};
        assign weighted_padded[tap] = {{(TOTAL_W - WEIGHTED_W) {1'b0}}, weighted_reg[tap]};
      end else begin : g_unused
        assign energy_padded[tap]   = {TOTAL_W{1'b0}};
        assign weighted_padded[tap] = {TOTAL_W{1'b0}};
      end
    end

    for (part = 0; part < GROUPS; part = part + 1) begin : g_group
      always @(posedge clk) begin
        energy_part_reg[part] <= (energy_padded[4*part] + energy_padded[4*part+1]) +
            (energy_padded[4*part+2] + energy_padded[4*part+3]);
        weight_part_reg[part] <= (weighted_padded[4*part] + weighted_padded[4*part+1]) +
            (weighted_padded[4*part+2] + weighted_padded[4*part+3]);
      end
    end
  endgenerate

  always @(posedge clk) begin
    energy_total_reg <= (energy_part_reg[0] + energy_part_reg[1]) +
        (energy_part_reg[2] + energy_part_reg[3]);
    weight_total_reg <= (weight_part_reg[0] + weight_part_reg[1]) +
        (weight_part_reg[2] + weight_part_reg[3]);
  end

  // --------------------------------------------------------------------------
  // Reload: centroid
  // --------------------------------------------------------------------------
  // c is the number of j in 0..13 with 2W >= (2j + 1) E, a rounded W / E.
  reg [TOTAL_W-1:0] threshold_reg    [0:THRESHOLDS-1];
  reg [TOTAL_W-1:0] twice_weight_reg;
  reg               zero_energy_reg;
  reg [COUNT_W-1:0] centroid_reg;

  generate
    for (tap = 0; tap < THRESHOLDS; tap = tap + 1) begin : g_threshold
      wire [4:0] odd_factor = 2 * tap + 1;

      always @(posedge clk) begin
        threshold_reg[tap] <= energy_total_reg * odd_factor;
      end
    end
  endgenerate

  always @(posedge clk) begin
    twice_weight_reg <= {weight_total_reg[TOTAL_W-2:0], 1'b0};
    zero_energy_reg  <= (energy_total_reg == {TOTAL_W{1'b0}});
  end

  reg     [THRESHOLDS-1:0] threshold_met;
  reg     [   COUNT_W-1:0] centroid_count;

  integer                  count_index;

  always @* begin
    centroid_count = {COUNT_W{1'b0}};
    for (count_index = 0; count_index < THRESHOLDS; count_index = count_index + 1) begin
      threshold_met[count_index] = (twice_weight_reg >= threshold_reg[count_index]);
      centroid_count = centroid_count + {{(COUNT_W - 1) {1'b0}}, threshold_met[count_index]};
    end
  end

  always @(posedge clk) begin
    if (zero_energy_reg) begin
      centroid_reg <= CENTRE[COUNT_W-1:0];
    end else begin
      centroid_reg <= centroid_count;
    end
  end

  // --------------------------------------------------------------------------
  // Reload: mirrored second row
  // --------------------------------------------------------------------------
  reg [ROW_W-1:0] mirror_row_reg;

  wire [PADDED_INDEX_W-1:0] mirror_base = {1'b0, centroid_reg, 1'b0} + SHIFT_PAD[PADDED_INDEX_W-1:0];

  integer mirror_index;
  reg [PADDED_INDEX_W-1:0] mirror_source;
  reg [TAP_CPX_W-1:0] mirror_xx;
  reg [TAP_CPX_W-1:0] mirror_xy;
  reg [ROW_W-1:0] mirror_row_next;

  // Sources outside the first row read zero taps from the padding, and a
  // zero tap mirrors to zero.
  always @* begin
    for (mirror_index = 0; mirror_index < TAPS; mirror_index = mirror_index + 1) begin
      mirror_source = mirror_base - mirror_index[PADDED_INDEX_W-1:0];
      mirror_xx = padded[FILTER_XX][mirror_source*TAP_CPX_W+:TAP_CPX_W];
      mirror_xy = padded[FILTER_XY][mirror_source*TAP_CPX_W+:TAP_CPX_W];
      // hyx = -conj(hxy), hyy = conj(hxx)
      mirror_row_next[mirror_index*TAP_CPX_W+:TAP_CPX_W] = {
        mirror_xy[TAP_CPX_W-1:TAP_W], negate_sat(mirror_xy[TAP_W-1:0])
      };
      mirror_row_next[(TAPS+mirror_index)*TAP_CPX_W+:TAP_CPX_W] = {
        negate_sat(mirror_xx[TAP_CPX_W-1:TAP_W]), mirror_xx[TAP_W-1:0]
      };
    end
  end

  always @(posedge clk) begin
    mirror_row_reg <= mirror_row_next;
  end

  // --------------------------------------------------------------------------
  // Bank update
  // --------------------------------------------------------------------------
  wire write_valid = req_write_reg && (req_addr_reg[7:6] == 2'b00) &&
      (req_addr_reg[ADDR_TAP_MSB:0] != 4'hF);
  wire [5:0] write_tap = {req_addr_reg[ADDR_OUTPUT], req_addr_reg[ADDR_INPUT]} * TAPS[5:0] +
      {2'b00, req_addr_reg[ADDR_TAP_MSB:0]};

  integer mask_filter;
  integer mask_tap;

  localparam FINE_W = TAP_W + FRAC_W;
  localparam UPDATED_W = DELTA_W + 1;

  localparam signed [UPDATED_W-1:0] FINE_MAX = $signed({{(UPDATED_W - FINE_W) {1'b0}}, TAP_MAX, {FRAC_W{1'b1}}});
  localparam signed [UPDATED_W-1:0] FINE_MIN = $signed({{(UPDATED_W - FINE_W) {1'b1}}, TAP_MIN, {FRAC_W{1'b0}}});

  integer update_part;
  reg signed [UPDATED_W-1:0] updated;

  always @* begin
    bank_next = bank_reg;
    frac_next = frac_reg;
    updated   = {UPDATED_W{1'b0}};

    // Adaptation update
    if (delta_valid) begin
      for (update_part = 0; update_part < PARTS; update_part = update_part + 1) begin
        updated = $signed({{(UPDATED_W - FINE_W) {bank_reg[update_part*TAP_W+TAP_W-1]}},
                           bank_reg[update_part*TAP_W+:TAP_W], frac_reg[update_part*FRAC_W+:FRAC_W]}) -
            $signed({delta[update_part*DELTA_W+DELTA_W-1], delta[update_part*DELTA_W+:DELTA_W]});
        if (updated > FINE_MAX) begin
          {bank_next[update_part*TAP_W+:TAP_W], frac_next[update_part*FRAC_W+:FRAC_W]} = FINE_MAX[FINE_W-1:0];
        end else if (updated < FINE_MIN) begin
          {bank_next[update_part*TAP_W+:TAP_W], frac_next[update_part*FRAC_W+:FRAC_W]} = FINE_MIN[FINE_W-1:0];
        end else begin
          {bank_next[update_part*TAP_W+:TAP_W], frac_next[update_part*FRAC_W+:FRAC_W]} = updated[FINE_W-1:0];
        end
      end
    end

    // Second row operations
    if (reload_done) begin
      bank_next[TAPS_BUS_W-1:ROW_W] = mirror_row_reg;
      frac_next[FRACS_W-1:FRACS_W/2] = FRACS_RESET[FRACS_W/2-1:0];
    end else if (req_shift_reg) begin
      bank_next[TAPS_BUS_W-1:ROW_W] = shifted_row;
      frac_next[FRACS_W-1:FRACS_W/2] = FRACS_RESET[FRACS_W/2-1:0];
    end

    // Window write on top of the row operation
    if (write_valid) begin
      bank_next[write_tap*TAP_CPX_W+:TAP_CPX_W] = req_wdata_reg;
      frac_next[write_tap*2*FRAC_W+:2*FRAC_W]   = {FRAC_HALF, FRAC_HALF};
    end

    if (req_reset_reg || req_restart_reg) begin
      bank_next = BANK_RESET;
      frac_next = FRACS_RESET;
    end

    // Taps outside the window are held at zero.
    for (mask_filter = 0; mask_filter < FILTERS; mask_filter = mask_filter + 1) begin
      for (mask_tap = 0; mask_tap < TAPS; mask_tap = mask_tap + 1) begin
        if (!window_mask[mask_tap]) begin
          bank_next[(mask_filter*TAPS+mask_tap)*TAP_CPX_W+:TAP_CPX_W] = {TAP_CPX_W{1'b0}};
          frac_next[(mask_filter*TAPS+mask_tap)*2*FRAC_W+:2*FRAC_W]   = {FRAC_HALF, FRAC_HALF};
        end
      end
    end

    taps_load_next = reload_done || req_shift_reg || write_valid || req_reset_reg ||
        req_restart_reg || delta_valid || window_changed;
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      bank_reg      <= BANK_RESET;
      frac_reg      <= FRACS_RESET;
      taps_load_reg <= 1'b0;
    end else begin
      bank_reg      <= bank_next;
      frac_reg      <= frac_next;
      taps_load_reg <= taps_load_next;
    end
  end

  // --------------------------------------------------------------------------
  // Register window read
  // --------------------------------------------------------------------------
  reg [TAP_CPX_W-1:0] tap_rdata_reg;

  wire read_valid = (tap_addr[7:6] == 2'b00) && (tap_addr[ADDR_TAP_MSB:0] != 4'hF);
  wire [          5:0] read_tap = {tap_addr[ADDR_OUTPUT], tap_addr[ADDR_INPUT]} * TAPS[5:0] +
      {2'b00, tap_addr[ADDR_TAP_MSB:0]};

  // The bank is read through a copy of 64 taps, so the six-bit index never
  // passes its end. read_valid keeps the index below 60 in any case.
  wire [PADDED_W-1:0] read_bank = {{(PADDED_W - TAPS_BUS_W) {1'b0}}, bank_reg};

  always @(posedge clk) begin
    if (!aresetn) begin
      tap_rdata_reg <= {TAP_CPX_W{1'b0}};
    end else if (read_valid) begin
      tap_rdata_reg <= read_bank[read_tap*TAP_CPX_W+:TAP_CPX_W];
    end else begin
      tap_rdata_reg <= {TAP_CPX_W{1'b0}};
    end
  end

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  wire bank_reset_due = req_reset_reg || req_restart_reg;

  reg        sing_restart_reg;
  reg [15:0] update_count_reg;
  reg [ 3:0] status_lag_reg;
  reg        status_rule_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      sing_restart_reg <= 1'b0;
      update_count_reg <= 16'd0;
      status_lag_reg   <= 4'd0;
      status_rule_reg  <= 1'b0;
    end else begin
      sing_restart_reg <= sing_pipe_reg[RELOAD_STAGES-1] && !bank_reset_due;
      if (delta_valid && !bank_reset_due) begin
        update_count_reg <= update_count_reg + 1'b1;
      end
      if (sing_detect) begin
        status_lag_reg  <= sing_lag;
        status_rule_reg <= sing_rule;
      end
    end
  end

  assign eq_status = {update_count_reg, 3'b000, status_rule_reg, status_lag_reg, 6'd0, mode_reg};
  assign sing_restart = sing_restart_reg;

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign taps      = bank_reg;
  assign taps_load = taps_load_reg;
  assign tap_rdata = tap_rdata_reg;

endmodule
