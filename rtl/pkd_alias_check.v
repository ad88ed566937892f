// ============================================================================
// pkd_alias_check.v : fourth-power test for a false frequency lock
// ============================================================================
`include "pkd_defines.vh"

module pkd_alias_check #(
    parameter LANES = 16
) (
    input  wire                  clk,
    input  wire                  aresetn,
    input  wire                  s_valid,
    input  wire [  48*LANES-1:0] s_data,
    // Only the frame fields are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`PKD_TAG_W-1:0] s_tag,
    input  wire [`PKD_REC_W-1:0] s_rec_head,
    input  wire [`PKD_REC_W-1:0] s_rec_next,
    input  wire [`PKD_CFG_W-1:0] cfg_bank0,
    input  wire [`PKD_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                  alias_run,
    input  wire                  alias_restart,
    input  wire [           3:0] alias_length,
    input  wire [           3:0] alias_threshold,
    output wire                  alias_valid,
    output wire                  alias_false,
    output wire                  alias_down,
    output wire [          15:0] alias_metric
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam SYM_W = `PKD_SYM_W;
  localparam CPX_W = `PKD_SYM_CPX_W;
  localparam PHASE_W = `PKD_PHASE_W;
  localparam LANE_BITS = $clog2(LANES);
  localparam LFSR_W = 7;
  localparam OFS_W = 8;
  localparam J_IN_W = 24;
  localparam J_W = J_IN_W + OFS_W + 1;
  localparam J_HALF_W = J_IN_W / 2;
  localparam HALF_GAIN_W = J_HALF_W + OFS_W;
  localparam RECIP_W = 18;
  localparam HYP_W = RECIP_W + OFS_W;
  localparam JD_W = J_W + PHASE_W + 1;
  localparam TRIG_W = 16;
  localparam SQUARE_W = 2 * SYM_W + 2;
  localparam W_W = 17;
  localparam FOURTH_PRODUCT_W = 2 * W_W + 1;
  localparam Q_W = 21;
  localparam HYP_PRODUCT_W = Q_W + TRIG_W;
  localparam METRIC_W = Q_W + 2;
  localparam SUM_W = METRIC_W + 1;
  localparam ACC_W = 40;
  localparam THRESHOLD_W = 4;
  localparam LIMIT_W = Q_W - 1 + THRESHOLD_W;
  // Two limits a row over at most 2^15 rows
  localparam LIMIT_ACC_W = LIMIT_W + 16;
  localparam COUNT_W = 16;
  localparam SKIP_W = 9;
  localparam [SKIP_W-1:0] SKIP_ROWS = 9'd256;
  localparam ROTATE_SHIFT = 15;

  genvar pol;

  // ==========================================================================
  // Run, restart and row skip
  // ==========================================================================
  reg run_reg;
  reg [SKIP_W-1:0] skip_reg;
  reg [LFSR_W-1:0] lfsr_reg;

  // The threshold is a register field, so taking it a cycle late costs
  // nothing and keeps the port budget out of the limit product.
  reg [THRESHOLD_W-1:0] threshold_reg;

  always @(posedge clk) begin
    threshold_reg <= alias_threshold;
  end

  wire restart = alias_restart | (alias_run & ~run_reg) | ~alias_run;

  always @(posedge clk) begin
    if (!aresetn) begin
      run_reg  <= 1'b0;
      skip_reg <= SKIP_ROWS;
      lfsr_reg <= {{(LFSR_W - 1) {1'b0}}, 1'b1};
    end else begin
      run_reg <= alias_run;
      if (restart) begin
        skip_reg <= SKIP_ROWS;
      end else if (s_valid && skip_reg != {SKIP_W{1'b0}}) begin
        skip_reg <= skip_reg - 1'b1;
      end
      if (s_valid) begin
        lfsr_reg <= {lfsr_reg[LFSR_W-2:0], lfsr_reg[6] ^ lfsr_reg[5]};
      end
    end
  end

  // ==========================================================================
  // Stage 1: lane, position and record
  // ==========================================================================
  wire [LANE_BITS-1:0] lane = lfsr_reg[LANE_BITS-1:0];
  // Lane fields are 16 and 4 bits in every build.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] train_mask_field = s_tag[`PKD_TAG_TRAIN_MASK];
  wire [3:0] grid_lane_field = s_tag[`PKD_TAG_GRID_LANE];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LANES-1:0] train_mask = train_mask_field[LANES-1:0];
  wire [LANE_BITS-1:0] grid_lane = grid_lane_field[LANE_BITS-1:0];
  wire [OFS_W-1:0] block_ofs = s_tag[`PKD_TAG_BLOCK_OFS];
  wire on_grid = s_tag[`PKD_TAG_GRID] & (grid_lane == lane);
  wire next_block = s_tag[`PKD_TAG_GRID] & (grid_lane != {LANE_BITS{1'b0}}) & (lane > grid_lane);
  wire sample = s_valid & alias_run & ~restart & (skip_reg == {SKIP_W{1'b0}}) &
      s_tag[`PKD_TAG_SYNC] & ~s_tag[`PKD_TAG_SF_START] & ~train_mask[lane] & ~on_grid;

  /* verilator lint_off WIDTHEXPAND */
  wire [OFS_W-1:0] position = next_block ? lane - grid_lane : block_ofs + lane;
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`PKD_REC_W-1:0] record = next_block ? s_rec_next : s_rec_head;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RECIP_W-1:0] recip = s_tag[`PKD_TAG_EPOCH] ? cfg_bank1[`PKD_CFG_RECIP_P] : cfg_bank0[`PKD_CFG_RECIP_P];

  reg valid_1_reg;
  reg [OFS_W-1:0] position_1_reg;
  reg [J_IN_W-1:0] j0_1_reg;
  reg [J_IN_W-1:0] j1_1_reg;
  reg [RECIP_W-1:0] recip_1_reg;
  reg [PHASE_W-1:0] mean_1_reg[0:`PKD_POLS-1];
  reg [PHASE_W-1:0] delta_1_reg[0:`PKD_POLS-1];
  reg [CPX_W-1:0] symbol_1_reg[0:`PKD_POLS-1];

  always @(posedge clk) begin
    if (!aresetn || restart) begin
      valid_1_reg <= 1'b0;
    end else begin
      valid_1_reg <= sample;
    end
  end

  always @(posedge clk) begin
    position_1_reg <= position;
    j0_1_reg       <= record[`PKD_REC_J0];
    j1_1_reg       <= record[`PKD_REC_J1];
    recip_1_reg    <= recip;
    mean_1_reg[0]  <= record[`PKD_REC_MEAN_X];
    mean_1_reg[1]  <= record[`PKD_REC_MEAN_Y];
    delta_1_reg[0] <= record[`PKD_REC_DELTA_X];
    delta_1_reg[1] <= record[`PKD_REC_DELTA_Y];
  end

  generate
    for (pol = 0; pol < `PKD_POLS; pol = pol + 1) begin : g_select
      wire [LANES*CPX_W-1:0] pol_data = s_data[pol*LANES*CPX_W+:LANES*CPX_W];
      always @(posedge clk) begin
        symbol_1_reg[pol] <= pol_data[lane*CPX_W+:CPX_W];
      end
    end
  endgenerate

  // ==========================================================================
  // Stages 2 to 5: interpolation gain, prior mean and hypothesis angle
  // ==========================================================================
  reg [HALF_GAIN_W-1:0] step_gain_low_2_reg;
  reg [HALF_GAIN_W-1:0] step_gain_high_2_reg;
  reg [J_IN_W-1:0] j0_2_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [HYP_W-1:0] hypothesis_2_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [J_W-1:0] gain_3_reg;
  reg [PHASE_W-1:0] hypothesis_3_reg;
  reg signed [JD_W-1:0] offset_4_reg[0:`PKD_POLS-1];
  reg [PHASE_W-1:0] mean_5_reg[0:`PKD_POLS-1];

  // Record fields and symbols wait beside the arithmetic.
  reg [PHASE_W-1:0] mean_2_reg[0:`PKD_POLS-1];
  reg [PHASE_W-1:0] mean_3_reg[0:`PKD_POLS-1];
  reg [PHASE_W-1:0] mean_4_reg[0:`PKD_POLS-1];
  reg [PHASE_W-1:0] delta_2_reg[0:`PKD_POLS-1];
  reg [PHASE_W-1:0] delta_3_reg[0:`PKD_POLS-1];
  reg [CPX_W-1:0] symbol_reg[2:7][0:`PKD_POLS-1];

  // The gain product is formed in halves and added with J0 in the next
  // stage, because the whole 8 by 24 product missed the clock in synthesis.
  always @(posedge clk) begin
    step_gain_low_2_reg <= position_1_reg * j1_1_reg[0+:J_HALF_W];
    step_gain_high_2_reg <= position_1_reg * j1_1_reg[J_HALF_W+:J_HALF_W];
    j0_2_reg <= j0_1_reg;
    hypothesis_2_reg <= position_1_reg * recip_1_reg;
    gain_3_reg           <= {{(J_W - HALF_GAIN_W - J_HALF_W) {1'b0}}, step_gain_high_2_reg, {J_HALF_W{1'b0}}} +
        {{(J_W - HALF_GAIN_W) {1'b0}}, step_gain_low_2_reg} + {{(J_W - J_IN_W) {1'b0}}, j0_2_reg};
    hypothesis_3_reg <= hypothesis_2_reg[3+:PHASE_W];
  end

  generate
    for (pol = 0; pol < `PKD_POLS; pol = pol + 1) begin : g_prior
      wire signed [JD_W-1:0] offset = $signed({1'b0, gain_3_reg}) * $signed(delta_3_reg[pol]);
      wire [PHASE_W-1:0] offset_phase = offset_4_reg[pol][J_IN_W+:PHASE_W];

      always @(posedge clk) begin
        mean_2_reg[pol] <= mean_1_reg[pol];
        mean_3_reg[pol] <= mean_2_reg[pol];
        mean_4_reg[pol] <= mean_3_reg[pol];
        delta_2_reg[pol] <= delta_1_reg[pol];
        delta_3_reg[pol] <= delta_2_reg[pol];
        offset_4_reg[pol] <= offset;
        mean_5_reg[pol] <= mean_4_reg[pol] + offset_phase;
        symbol_reg[2][pol] <= symbol_1_reg[pol];
        symbol_reg[3][pol] <= symbol_reg[2][pol];
        symbol_reg[4][pol] <= symbol_reg[3][pol];
        symbol_reg[5][pol] <= symbol_reg[4][pol];
        symbol_reg[6][pol] <= symbol_reg[5][pol];
        symbol_reg[7][pol] <= symbol_reg[6][pol];
      end
    end
  endgenerate

  // ==========================================================================
  // Stages 6 to 9: derotation by the prior mean
  // ==========================================================================
  wire signed [SYM_W-1:0] rotated_re[0:`PKD_POLS-1];
  wire signed [SYM_W-1:0] rotated_im[0:`PKD_POLS-1];

  generate
    for (pol = 0; pol < `PKD_POLS; pol = pol + 1) begin : g_derotate
      wire signed [TRIG_W-1:0] cosine;
      wire signed [TRIG_W-1:0] sine;

      pkd_sincos #(
          .OUT_W(TRIG_W)
      ) u_sincos (
          .clk    (clk),
          .phase  ({PHASE_W{1'b0}} - mean_5_reg[pol]),
          .cos_out(cosine),
          .sin_out(sine)
      );

      pkd_cmul #(
          .A_W  (SYM_W),
          .B_W  (TRIG_W),
          .P_W  (SYM_W),
          .SHIFT(ROTATE_SHIFT)
      ) u_cmul (
          .clk (clk),
          .a_re(symbol_reg[7][pol][0+:SYM_W]),
          .a_im(symbol_reg[7][pol][SYM_W+:SYM_W]),
          .b_re(cosine),
          .b_im(sine),
          .p_re(rotated_re[pol]),
          .p_im(rotated_im[pol])
      );
    end
  endgenerate

  // Hypothesis rotation, two cycles after its angle
  wire signed [TRIG_W-1:0] hypothesis_cos;
  wire signed [TRIG_W-1:0] hypothesis_sin;

  pkd_sincos #(
      .OUT_W(TRIG_W)
  ) u_hypothesis (
      .clk    (clk),
      .phase  (hypothesis_3_reg),
      .cos_out(hypothesis_cos),
      .sin_out(hypothesis_sin)
  );

  reg signed [TRIG_W-1:0] cos_reg[6:11];
  reg signed [TRIG_W-1:0] sin_reg[6:11];
  integer delay;

  always @(posedge clk) begin
    cos_reg[6] <= hypothesis_cos;
    sin_reg[6] <= hypothesis_sin;
    for (delay = 7; delay <= 11; delay = delay + 1) begin
      cos_reg[delay] <= cos_reg[delay-1];
      sin_reg[delay] <= sin_reg[delay-1];
    end
  end

  // ==========================================================================
  // Stages 10 to 13: fourth power and metrics
  // ==========================================================================
  reg signed [W_W-1:0] square_re_reg[0:`PKD_POLS-1];
  reg signed [W_W-1:0] square_im_reg[0:`PKD_POLS-1];
  reg signed [Q_W-1:0] fourth_re_reg[0:`PKD_POLS-1];
  reg signed [Q_W-1:0] fourth_im_reg[0:`PKD_POLS-1];
  reg [Q_W-2:0] power_reg[0:`PKD_POLS-1];
  reg signed [HYP_PRODUCT_W-1:0] real_cos_reg[0:`PKD_POLS-1];
  reg signed [HYP_PRODUCT_W-1:0] imag_sin_reg[0:`PKD_POLS-1];
  reg signed [Q_W-1:0] fourth_12_reg[0:`PKD_POLS-1];
  reg [Q_W-2:0] power_12_reg[0:`PKD_POLS-1];
  reg signed [METRIC_W-1:0] metric_true_reg[0:`PKD_POLS-1];
  reg signed [METRIC_W-1:0] metric_down_reg[0:`PKD_POLS-1];
  reg signed [METRIC_W-1:0] metric_up_reg[0:`PKD_POLS-1];
  reg [LIMIT_W-1:0] limit_13_reg[0:`PKD_POLS-1];

  generate
    for (pol = 0; pol < `PKD_POLS; pol = pol + 1) begin : g_fourth
      wire signed [SQUARE_W-1:0] rr = rotated_re[pol] * rotated_re[pol];
      wire signed [SQUARE_W-1:0] ii = rotated_im[pol] * rotated_im[pol];
      wire signed [SQUARE_W-1:0] ri = rotated_re[pol] * rotated_im[pol];
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [SQUARE_W-1:0] square_re = (rr - ii) >>> 8;
      wire signed [SQUARE_W-1:0] square_im = (ri <<< 1) >>> 8;
      /* verilator lint_on UNUSEDSIGNAL */

      wire signed [FOURTH_PRODUCT_W-1:0] ww_rr = square_re_reg[pol] * square_re_reg[pol];
      wire signed [FOURTH_PRODUCT_W-1:0] ww_ii = square_im_reg[pol] * square_im_reg[pol];
      wire signed [FOURTH_PRODUCT_W-1:0] ww_ri = square_re_reg[pol] * square_im_reg[pol];
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [FOURTH_PRODUCT_W-1:0] fourth_re = (ww_rr - ww_ii) >>> 12;
      wire signed [FOURTH_PRODUCT_W-1:0] fourth_im = (ww_ri <<< 1) >>> 12;
      wire [FOURTH_PRODUCT_W-1:0] power = (ww_rr + ww_ii) >> 12;
      wire signed [HYP_PRODUCT_W:0] down_sum = real_cos_reg[pol] - imag_sin_reg[pol];
      wire signed [HYP_PRODUCT_W:0] up_sum = real_cos_reg[pol] + imag_sin_reg[pol];
      wire signed [HYP_PRODUCT_W:0] down_rotated = down_sum >>> ROTATE_SHIFT;
      wire signed [HYP_PRODUCT_W:0] up_rotated = up_sum >>> ROTATE_SHIFT;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        square_re_reg[pol] <= square_re[W_W-1:0];
        square_im_reg[pol] <= square_im[W_W-1:0];
        fourth_re_reg[pol] <= fourth_re[Q_W-1:0];
        fourth_im_reg[pol] <= fourth_im[Q_W-1:0];
        power_reg[pol] <= power[Q_W-2:0];
        real_cos_reg[pol] <= fourth_re_reg[pol] * cos_reg[11];
        imag_sin_reg[pol] <= fourth_im_reg[pol] * sin_reg[11];
        fourth_12_reg[pol] <= fourth_re_reg[pol];
        power_12_reg[pol] <= power_reg[pol];
        metric_true_reg[pol] <= -{{(METRIC_W - Q_W) {fourth_12_reg[pol][Q_W-1]}}, fourth_12_reg[pol]};
        metric_down_reg[pol] <= -down_rotated[METRIC_W-1:0];
        metric_up_reg[pol] <= -up_rotated[METRIC_W-1:0];
        limit_13_reg[pol] <= power_12_reg[pol] * threshold_reg;
      end
    end
  endgenerate

  // Sample valid beside the arithmetic
  reg [13:2] valid_reg;

  always @(posedge clk) begin
    if (!aresetn || restart) begin
      valid_reg <= 12'd0;
    end else begin
      valid_reg <= {valid_reg[12:2], valid_1_reg};
    end
  end

  // ==========================================================================
  // Stage 14: both polarizations
  // ==========================================================================
  reg valid_14_reg;
  reg signed [SUM_W-1:0] sum_true_reg;
  reg signed [SUM_W-1:0] sum_down_reg;
  reg signed [SUM_W-1:0] sum_up_reg;
  reg [LIMIT_W:0] sum_limit_reg;

  always @(posedge clk) begin
    if (!aresetn || restart) begin
      valid_14_reg <= 1'b0;
    end else begin
      valid_14_reg <= valid_reg[13];
    end
  end

  always @(posedge clk) begin
    sum_true_reg  <= {metric_true_reg[0][METRIC_W-1], metric_true_reg[0]} +
                     {metric_true_reg[1][METRIC_W-1], metric_true_reg[1]};
    sum_down_reg  <= {metric_down_reg[0][METRIC_W-1], metric_down_reg[0]} +
                     {metric_down_reg[1][METRIC_W-1], metric_down_reg[1]};
    sum_up_reg    <= {metric_up_reg[0][METRIC_W-1], metric_up_reg[0]} +
                     {metric_up_reg[1][METRIC_W-1], metric_up_reg[1]};
    sum_limit_reg <= {1'b0, limit_13_reg[0]} + {1'b0, limit_13_reg[1]};
  end

  // ==========================================================================
  // Stage 15: average
  // ==========================================================================
  reg signed [ACC_W-1:0] acc_true_reg;
  reg signed [ACC_W-1:0] acc_down_reg;
  reg signed [ACC_W-1:0] acc_up_reg;
  reg [LIMIT_ACC_W-1:0] acc_limit_reg;
  reg [COUNT_W-1:0] rows_reg;

  wire [COUNT_W:0] rows_needed = {{COUNT_W{1'b0}}, 1'b1} << alias_length;
  wire last_row = valid_14_reg & ({1'b0, rows_reg} + 1'b1 >= rows_needed);

  wire signed [ACC_W-1:0] next_true = acc_true_reg + {{(ACC_W - SUM_W) {sum_true_reg[SUM_W-1]}}, sum_true_reg};
  wire signed [ACC_W-1:0] next_down = acc_down_reg + {{(ACC_W - SUM_W) {sum_down_reg[SUM_W-1]}}, sum_down_reg};
  wire signed [ACC_W-1:0] next_up = acc_up_reg + {{(ACC_W - SUM_W) {sum_up_reg[SUM_W-1]}}, sum_up_reg};
  wire [LIMIT_ACC_W-1:0] next_limit = acc_limit_reg + {{(LIMIT_ACC_W - LIMIT_W - 1) {1'b0}}, sum_limit_reg};

  reg final_valid_reg;
  reg signed [ACC_W-1:0] final_true_reg;
  reg signed [ACC_W-1:0] final_down_reg;
  reg signed [ACC_W-1:0] final_up_reg;
  reg [LIMIT_ACC_W-1:0] final_limit_reg;

  always @(posedge clk) begin
    if (!aresetn || restart || last_row) begin
      acc_true_reg  <= {ACC_W{1'b0}};
      acc_down_reg  <= {ACC_W{1'b0}};
      acc_up_reg    <= {ACC_W{1'b0}};
      acc_limit_reg <= {LIMIT_ACC_W{1'b0}};
      rows_reg      <= {COUNT_W{1'b0}};
    end else if (valid_14_reg) begin
      acc_true_reg  <= next_true;
      acc_down_reg  <= next_down;
      acc_up_reg    <= next_up;
      acc_limit_reg <= next_limit;
      rows_reg      <= rows_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!aresetn || restart) begin
      final_valid_reg <= 1'b0;
    end else begin
      final_valid_reg <= last_row;
    end
  end

  always @(posedge clk) begin
    if (last_row) begin
      final_true_reg  <= next_true;
      final_down_reg  <= next_down;
      final_up_reg    <= next_up;
      final_limit_reg <= next_limit;
    end
  end

  // ==========================================================================
  // Verdict stage 1: margins over the neighbours, direction and metric
  // ==========================================================================
  localparam MARGIN_W = ACC_W + 1;
  localparam COMPARE_W = MARGIN_W + 5;

  wire [4:0] metric_shift = {1'b0, alias_length} + 5'd1;
  wire signed [ACC_W-1:0] metric_wide = final_true_reg >>> metric_shift;
  wire metric_high = (metric_wide > $signed({{(ACC_W - 16) {1'b0}}, 16'h7FFF}));
  wire metric_low = (metric_wide < $signed({{(ACC_W - 16) {1'b1}}, 16'h8000}));

  reg verdict_valid_reg;
  reg signed [MARGIN_W-1:0] margin_down_reg;
  reg signed [MARGIN_W-1:0] margin_up_reg;
  reg verdict_down_reg;
  reg [LIMIT_ACC_W-1:0] verdict_limit_reg;
  reg [15:0] verdict_metric_reg;

  always @(posedge clk) begin
    if (!aresetn || restart) begin
      verdict_valid_reg <= 1'b0;
    end else begin
      verdict_valid_reg <= final_valid_reg;
    end
  end

  always @(posedge clk) begin
    margin_down_reg    <= {final_true_reg[ACC_W-1], final_true_reg} - {final_down_reg[ACC_W-1], final_down_reg};
    margin_up_reg      <= {final_true_reg[ACC_W-1], final_true_reg} - {final_up_reg[ACC_W-1], final_up_reg};
    verdict_down_reg <= (final_down_reg > final_up_reg);
    verdict_limit_reg <= final_limit_reg;
    verdict_metric_reg <= metric_high ? 16'h7FFF : (metric_low ? 16'h8000 : metric_wide[15:0]);
  end

  // ==========================================================================
  // Verdict stage 2: 16 times the margin over the better neighbour against the limit
  // ==========================================================================
  wire signed [MARGIN_W-1:0] margin = verdict_down_reg ? margin_down_reg : margin_up_reg;
  wire signed [COMPARE_W-1:0] scaled_margin = {
    {(COMPARE_W - MARGIN_W - 4) {margin[MARGIN_W-1]}}, margin, 4'd0
  };
  wire signed [COMPARE_W-1:0] limit = {{(COMPARE_W - LIMIT_ACC_W) {1'b0}}, verdict_limit_reg};
  wire true_lock = (scaled_margin >= limit);
  wire false_lock = (scaled_margin <= -limit);

  reg alias_valid_reg;
  reg alias_false_reg;
  reg alias_down_reg;
  reg [15:0] alias_metric_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      alias_valid_reg  <= 1'b0;
      alias_false_reg  <= 1'b0;
      alias_down_reg   <= 1'b0;
      alias_metric_reg <= 16'd0;
    end else begin
      alias_valid_reg <= verdict_valid_reg & ~restart & (true_lock | false_lock);
      if (verdict_valid_reg) begin
        alias_false_reg  <= ~true_lock;
        alias_down_reg   <= verdict_down_reg;
        alias_metric_reg <= verdict_metric_reg;
      end
    end
  end

  assign alias_valid  = alias_valid_reg;
  assign alias_false  = alias_false_reg;
  assign alias_down   = alias_down_reg;
  assign alias_metric = alias_metric_reg;

endmodule
