// ============================================================================
// pkd_eq_sing.v : polarization singularity detector
// ============================================================================
`include "pkd_defines.vh"

module pkd_eq_sing #(
    parameter LANES = 16
) (
    input  wire                                      clk,
    input  wire                                      aresetn,
    input  wire                                      in_valid,
    input  wire [                `PKD_MAX_LANES-1:0] in_lane_valid,
    input  wire [                   `PKD_LANE_W-1:0] in_head_lane,
    input  wire [`PKD_POLS*LANES*`PKD_SYM_CPX_W-1:0] in_data,
    input  wire [                   `PKD_LANE_W-1:0] in_lane,
    input  wire                                      in_stat,
    input  wire [                `PKD_EQ_MODE_W-1:0] in_mode,
    input  wire [                `PKD_EQ_MODE_W-1:0] mode,
    input  wire                                      clear,
    input  wire [                               3:0] log_terms,
    input  wire [                               7:0] threshold,
    input  wire                                      training_enable,
    input  wire                                      training_match,
    output wire                                      detect,
    output wire [                               3:0] detect_lag,
    output wire                                      detect_rule
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam SYM_W = `PKD_SYM_W;
  localparam SYM_CPX_W = `PKD_SYM_CPX_W;
  localparam MODE_W = `PKD_EQ_MODE_W;
  localparam LAGS = 15;
  localparam CENTRE = (LAGS - 1) / 2;
  localparam PAIR_W = 2 * SYM_CPX_W;
  localparam PRODUCT_W = 2 * SYM_W;
  localparam SUM_W = PRODUCT_W + 1;
  localparam TERM_W = SUM_W - 8;
  localparam COUNT_W = 11;
  localparam CORR_ACC_W = TERM_W + 10;
  localparam ENERGY_ACC_W = TERM_W + 10;
  localparam MEAN_W = 16;
  localparam SQUARE_W = 2 * MEAN_W;
  localparam TEST_W = SQUARE_W + 9;

  localparam [MODE_W-1:0] MODE_CMA = `PKD_EQ_MODE_CMA;
  localparam [MODE_W-1:0] MODE_RDE = `PKD_EQ_MODE_RDE;

  localparam signed [SUM_W-1:0] ROUND_TERM = 128;
  localparam [SUM_W-1:0] ROUND_ENERGY = 128;
  localparam signed [CORR_ACC_W-1:0] MEAN_MAX = (1 << (MEAN_W - 1)) - 1;
  localparam signed [CORR_ACC_W-1:0] MEAN_MIN = -(1 << (MEAN_W - 1));

  genvar lane;
  genvar lag;

  // --------------------------------------------------------------------------
  // Stage 1: output window of the gradient lane
  // --------------------------------------------------------------------------
  // Each lane symbol is {Y, X}.
  wire [LANES*PAIR_W-1:0] lane_pairs;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_pairs
      assign lane_pairs[lane*PAIR_W+:PAIR_W] = {
        in_data[(LANES+lane)*SYM_CPX_W+:SYM_CPX_W], in_data[lane*SYM_CPX_W+:SYM_CPX_W]
      };
    end
  endgenerate

  wire [LAGS*PAIR_W-1:0] window;

  pkd_eq_window #(
      .LANES   (LANES),
      .SYMBOL_W(PAIR_W),
      .SPAN    (LAGS)
  ) u_window (
      .clk          (clk),
      .aresetn      (aresetn),
      .in_valid     (in_valid),
      .in_lane_valid(in_lane_valid),
      .in_head_lane (in_head_lane),
      .in_data      (lane_pairs),
      .select_lane  (in_lane),
      .window       (window)
  );

  reg                 s1_valid_reg;
  reg [   MODE_W-1:0] s1_mode_reg;
  reg [SYM_CPX_W-1:0] x_reg;
  reg [SYM_CPX_W-1:0] y_reg           [0:LAGS-1];

  integer back;

  always @(posedge clk) begin
    if (!aresetn) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid && in_stat;
    end
  end

  always @(posedge clk) begin
    s1_mode_reg <= in_mode;
    x_reg       <= window[CENTRE*PAIR_W+:SYM_CPX_W];
    for (back = 0; back < LAGS; back = back + 1) begin
      y_reg[back] <= window[back*PAIR_W+SYM_CPX_W+:SYM_CPX_W];
    end
  end

  // --------------------------------------------------------------------------
  // Stages 2 and 3: products and rounded terms
  // --------------------------------------------------------------------------
  reg s2_valid_reg;
  reg s3_valid_reg;
  reg [MODE_W-1:0] s2_mode_reg;
  reg [MODE_W-1:0] s3_mode_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_mode_reg <= s1_mode_reg;
    s3_mode_reg <= s2_mode_reg;
  end

  wire signed [SYM_W-1:0] x_i = x_reg[SYM_W-1:0];
  wire signed [SYM_W-1:0] x_q = x_reg[SYM_CPX_W-1:SYM_W];

  // Lag d = back - CENTRE compares X at symbol s - 7 with Y at s - back.
  wire signed [TERM_W-1:0] corr_re[0:LAGS-1];
  wire signed [TERM_W-1:0] corr_im[0:LAGS-1];

  generate
    for (lag = 0; lag < LAGS; lag = lag + 1) begin : g_lag
      wire signed [SYM_W-1:0] y_i = y_reg[lag][SYM_W-1:0];
      wire signed [SYM_W-1:0] y_q = y_reg[lag][SYM_CPX_W-1:SYM_W];

      reg signed [PRODUCT_W-1:0] ii_reg;
      reg signed [PRODUCT_W-1:0] qq_reg;
      reg signed [PRODUCT_W-1:0] qi_reg;
      reg signed [PRODUCT_W-1:0] iq_reg;
      reg signed [TERM_W-1:0] re_reg;
      reg signed [TERM_W-1:0] im_reg;

      always @(posedge clk) begin
        ii_reg <= x_i * y_i;
        qq_reg <= x_q * y_q;
        qi_reg <= x_q * y_i;
        iq_reg <= x_i * y_q;
      end

      wire signed [SUM_W-1:0] sum_re = $signed({ii_reg[PRODUCT_W-1], ii_reg}) +
          $signed({qq_reg[PRODUCT_W-1], qq_reg}) + ROUND_TERM;
      wire signed [SUM_W-1:0] sum_im = $signed({qi_reg[PRODUCT_W-1], qi_reg}) -
          $signed({iq_reg[PRODUCT_W-1], iq_reg}) + ROUND_TERM;

      // The low bits are dropped by the rounding.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [15:0] unused_low = {sum_re[7:0], sum_im[7:0]};
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        re_reg <= sum_re[SUM_W-1:8];
        im_reg <= sum_im[SUM_W-1:8];
      end

      assign corr_re[lag] = re_reg;
      assign corr_im[lag] = im_reg;
    end
  endgenerate

  // Energies of x and of y at lag 0
  wire signed [SYM_W-1:0] y0_i = y_reg[CENTRE][SYM_W-1:0];
  wire signed [SYM_W-1:0] y0_q = y_reg[CENTRE][SYM_CPX_W-1:SYM_W];

  reg [PRODUCT_W-1:0] xx_i_reg;
  reg [PRODUCT_W-1:0] xx_q_reg;
  reg [PRODUCT_W-1:0] yy_i_reg;
  reg [PRODUCT_W-1:0] yy_q_reg;
  reg [TERM_W-1:0] energy_x_reg;
  reg [TERM_W-1:0] energy_y_reg;

  always @(posedge clk) begin
    xx_i_reg <= x_i * x_i;
    xx_q_reg <= x_q * x_q;
    yy_i_reg <= y0_i * y0_i;
    yy_q_reg <= y0_q * y0_q;
  end

  wire [SUM_W-1:0] energy_x_sum = {1'b0, xx_i_reg} + {1'b0, xx_q_reg} + ROUND_ENERGY;
  wire [SUM_W-1:0] energy_y_sum = {1'b0, yy_i_reg} + {1'b0, yy_q_reg} + ROUND_ENERGY;

  // The low bits are dropped by the rounding and the top bit is always clear.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] unused_energy_low = {energy_x_sum[7:0], energy_y_sum[7:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    energy_x_reg <= energy_x_sum[SUM_W-1:8];
    energy_y_reg <= energy_y_sum[SUM_W-1:8];
  end

  // --------------------------------------------------------------------------
  // Stage 4: statistic accumulators
  // --------------------------------------------------------------------------
  wire [3:0] log_clamped = (log_terms < 4'd4) ? 4'd4 : (log_terms > 4'd10) ? 4'd10 : log_terms;
  wire [COUNT_W-1:0] last_count = ({{(COUNT_W - 1) {1'b0}}, 1'b1} << log_clamped) - 1'b1;

  wire       add;
  wire       block_done;
  wire       final_valid;
  reg  [3:0] final_log_reg;

  pkd_eq_block_count #(
      .COUNT_W(COUNT_W)
  ) u_count (
      .clk        (clk),
      .aresetn    (aresetn),
      .clear      (clear),
      .term_valid (s3_valid_reg),
      .term_mode  (s3_mode_reg),
      .mode       (mode),
      .last_count (last_count),
      .add        (add),
      .block_done (block_done),
      .final_valid(final_valid)
  );

  always @(posedge clk) begin
    final_log_reg <= log_clamped;
  end

  reg signed [CORR_ACC_W-1:0] acc_re_reg[0:LAGS-1];
  reg signed [CORR_ACC_W-1:0] acc_im_reg[0:LAGS-1];
  reg signed [CORR_ACC_W-1:0] final_re_reg[0:LAGS-1];
  reg signed [CORR_ACC_W-1:0] final_im_reg[0:LAGS-1];
  reg [ENERGY_ACC_W-1:0] acc_x_reg;
  reg [ENERGY_ACC_W-1:0] acc_y_reg;
  reg [ENERGY_ACC_W-1:0] final_x_reg;
  reg [ENERGY_ACC_W-1:0] final_y_reg;

  generate
    for (lag = 0; lag < LAGS; lag = lag + 1) begin : g_acc
      wire signed [CORR_ACC_W-1:0] sum_re = acc_re_reg[lag] +
          {{(CORR_ACC_W - TERM_W) {corr_re[lag][TERM_W-1]}}, corr_re[lag]};
      wire signed [CORR_ACC_W-1:0] sum_im = acc_im_reg[lag] +
          {{(CORR_ACC_W - TERM_W) {corr_im[lag][TERM_W-1]}}, corr_im[lag]};

      always @(posedge clk) begin
        if (!aresetn || clear || block_done) begin
          acc_re_reg[lag] <= {CORR_ACC_W{1'b0}};
          acc_im_reg[lag] <= {CORR_ACC_W{1'b0}};
        end else if (add) begin
          acc_re_reg[lag] <= sum_re;
          acc_im_reg[lag] <= sum_im;
        end
      end

      always @(posedge clk) begin
        if (block_done) begin
          final_re_reg[lag] <= sum_re;
          final_im_reg[lag] <= sum_im;
        end
      end
    end
  endgenerate

  wire [ENERGY_ACC_W-1:0] sum_x = acc_x_reg + {{(ENERGY_ACC_W - TERM_W) {1'b0}}, energy_x_reg};
  wire [ENERGY_ACC_W-1:0] sum_y = acc_y_reg + {{(ENERGY_ACC_W - TERM_W) {1'b0}}, energy_y_reg};

  always @(posedge clk) begin
    if (!aresetn || clear || block_done) begin
      acc_x_reg <= {ENERGY_ACC_W{1'b0}};
      acc_y_reg <= {ENERGY_ACC_W{1'b0}};
    end else if (add) begin
      acc_x_reg <= sum_x;
      acc_y_reg <= sum_y;
    end
  end

  always @(posedge clk) begin
    if (block_done) begin
      final_x_reg <= sum_x;
      final_y_reg <= sum_y;
    end
  end

  // --------------------------------------------------------------------------
  // Test stage 1: means
  // --------------------------------------------------------------------------
  reg t1_valid_reg;
  reg t2_valid_reg;
  reg t3_valid_reg;
  reg t4_valid_reg;
  reg signed [MEAN_W-1:0] mean_re_reg[0:LAGS-1];
  reg signed [MEAN_W-1:0] mean_im_reg[0:LAGS-1];
  reg [MEAN_W-1:0] mean_x_reg;
  reg [MEAN_W-1:0] mean_y_reg;

  always @(posedge clk) begin
    if (!aresetn || clear) begin
      t1_valid_reg <= 1'b0;
      t2_valid_reg <= 1'b0;
      t3_valid_reg <= 1'b0;
      t4_valid_reg <= 1'b0;
    end else begin
      t1_valid_reg <= final_valid;
      t2_valid_reg <= t1_valid_reg;
      t3_valid_reg <= t2_valid_reg;
      t4_valid_reg <= t3_valid_reg;
    end
  end

  function signed [MEAN_W-1:0] mean_signed;
    input signed [CORR_ACC_W-1:0] value;
    input [3:0] shift;
    reg signed [CORR_ACC_W-1:0] shifted;
    begin
      shifted = value >>> shift;
      if (shifted > MEAN_MAX) begin
        mean_signed = MEAN_MAX[MEAN_W-1:0];
      end else if (shifted < MEAN_MIN) begin
        mean_signed = MEAN_MIN[MEAN_W-1:0];
      end else begin
        mean_signed = shifted[MEAN_W-1:0];
      end
    end
  endfunction

  function [MEAN_W-1:0] mean_unsigned;
    input [ENERGY_ACC_W-1:0] value;
    input [3:0] shift;
    reg [ENERGY_ACC_W-1:0] shifted;
    begin
      shifted = value >> shift;
      if (shifted[ENERGY_ACC_W-1:MEAN_W] != {(ENERGY_ACC_W - MEAN_W) {1'b0}}) begin
        mean_unsigned = {MEAN_W{1'b1}};
      end else begin
        mean_unsigned = shifted[MEAN_W-1:0];
      end
    end
  endfunction

  integer mean_lag;

  always @(posedge clk) begin
    for (mean_lag = 0; mean_lag < LAGS; mean_lag = mean_lag + 1) begin
      mean_re_reg[mean_lag] <= mean_signed(final_re_reg[mean_lag], final_log_reg);
      mean_im_reg[mean_lag] <= mean_signed(final_im_reg[mean_lag], final_log_reg);
    end
    mean_x_reg <= mean_unsigned(final_x_reg, final_log_reg);
    mean_y_reg <= mean_unsigned(final_y_reg, final_log_reg);
  end

  // --------------------------------------------------------------------------
  // Test stages 2 to 5: squared correlation against the energies
  // --------------------------------------------------------------------------
  // The threshold comes from a port, so it is registered ahead of its product.
  // The product is split over two stages by the halves of the threshold.
  localparam THRESHOLD_HALF = 4;
  localparam PARTIAL_W = SQUARE_W + THRESHOLD_HALF;

  reg [7:0] threshold_reg;

  always @(posedge clk) begin
    threshold_reg <= threshold;
  end

  reg [SQUARE_W-1:0] square_re_reg[0:LAGS-1];
  reg [SQUARE_W-1:0] square_im_reg[0:LAGS-1];
  reg [SQUARE_W-1:0] energy_product_reg;
  reg [TEST_W-1:0] left_reg[0:LAGS-1];
  reg [TEST_W-1:0] left_late_reg[0:LAGS-1];
  reg [PARTIAL_W-1:0] right_low_reg;
  reg [PARTIAL_W-1:0] right_high_reg;
  reg [TEST_W-1:0] right_reg;

  integer test_lag;

  function [SQUARE_W-1:0] square;
    input signed [MEAN_W-1:0] value;
    reg signed [SQUARE_W-1:0] product;
    begin
      product = value * value;
      square  = product;
    end
  endfunction

  always @(posedge clk) begin
    for (test_lag = 0; test_lag < LAGS; test_lag = test_lag + 1) begin
      square_re_reg[test_lag] <= square(mean_re_reg[test_lag]);
      square_im_reg[test_lag] <= square(mean_im_reg[test_lag]);
      left_reg[test_lag] <= ({{(TEST_W - SQUARE_W) {1'b0}}, square_re_reg[test_lag]} +
                             {{(TEST_W - SQUARE_W) {1'b0}}, square_im_reg[test_lag]}) << 8;
      left_late_reg[test_lag] <= left_reg[test_lag];
    end
    energy_product_reg <= mean_x_reg * mean_y_reg;
    right_low_reg <= energy_product_reg * threshold_reg[THRESHOLD_HALF-1:0];
    right_high_reg <= energy_product_reg * threshold_reg[7:THRESHOLD_HALF];
    right_reg <= {{(TEST_W - PARTIAL_W) {1'b0}}, right_low_reg} +
        ({{(TEST_W - PARTIAL_W) {1'b0}}, right_high_reg} << THRESHOLD_HALF);
  end

  // Smallest singular lag
  reg        singular;
  reg [3:0] singular_lag;

  integer pick;

  always @* begin
    singular     = 1'b0;
    singular_lag = 4'd0;
    for (pick = LAGS - 1; pick >= 0; pick = pick - 1) begin
      if (left_late_reg[pick] >= right_reg) begin
        singular     = 1'b1;
        singular_lag = pick[3:0] - CENTRE[3:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Detection
  // --------------------------------------------------------------------------
  wire blind_mode = (mode == MODE_CMA) || (mode == MODE_RDE);
  wire statistic_hit = t4_valid_reg && singular;
  wire training_hit = training_enable && training_match && blind_mode;

  reg skip_reg;
  reg detect_reg;
  reg [3:0] detect_lag_reg;
  reg detect_rule_reg;

  wire statistic_detect = statistic_hit && !skip_reg;

  always @(posedge clk) begin
    if (!aresetn || clear) begin
      skip_reg   <= 1'b0;
      detect_reg <= 1'b0;
    end else begin
      detect_reg <= statistic_detect || training_hit;
      if (statistic_detect || training_hit) begin
        skip_reg <= 1'b1;
      end else if (t4_valid_reg) begin
        skip_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      detect_lag_reg  <= 4'd0;
      detect_rule_reg <= 1'b0;
    end else if (!clear && (statistic_detect || training_hit)) begin
      detect_lag_reg  <= statistic_detect ? singular_lag : 4'd0;
      detect_rule_reg <= !statistic_detect;
    end
  end

  assign detect      = detect_reg;
  assign detect_lag  = detect_lag_reg;
  assign detect_rule = detect_rule_reg;

endmodule
