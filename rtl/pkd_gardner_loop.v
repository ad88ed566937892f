// ============================================================================
// pkd_gardner_loop.v : timing loop filter, lock indicator and step
// ============================================================================

module pkd_gardner_loop #(
    parameter LANES    = 16,
    parameter STEP_MIN = 24'h43C000,
    parameter STEP_MAX = 24'h44C000
) (
    input  wire               clk,
    input  wire               aresetn,
    input  wire               in_valid,
    input  wire signed [26:0] in_error,
    input  wire signed [25:0] in_quad,
    input  wire signed [25:0] in_power,
    input  wire               run,
    input  wire               restart,
    input  wire        [ 4:0] kp_shift,
    input  wire        [ 4:0] ki_shift,
    input  wire        [23:0] tim_step,
    output wire        [23:0] step,
    output wire               lock,
    output wire        [15:0] integral
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam ERROR_W = 27;
  localparam SMOOTH_SHIFT = 3;
  localparam SMOOTH_W = ERROR_W + SMOOTH_SHIFT;
  localparam ENERGY_W = 26;
  localparam FRAC_W = 16;
  localparam INCREMENT_W = ERROR_W + FRAC_W;
  localparam INTEGRAL_W = 32;
  localparam SUM_W = INCREMENT_W + 1;
  localparam OUT_W = 16;
  localparam PROPORTIONAL_SUM_W = ERROR_W + 1;
  localparam STEP_W = 24;
  localparam STEP_SUM_W = STEP_W + 2;
  localparam AVERAGE_SHIFT = 10;
  localparam AVERAGE_W = 36;
  localparam COMPARE_W = AVERAGE_W + 9;
  localparam LANE_SHIFT = $clog2(LANES);

  localparam signed [SUM_W-1:0] INTEGRAL_MAX = {
    {(SUM_W - INTEGRAL_W + 1) {1'b0}}, {(INTEGRAL_W - 1) {1'b1}}
  };
  localparam signed [SUM_W-1:0] INTEGRAL_MIN = {
    {(SUM_W - INTEGRAL_W + 1) {1'b1}}, {(INTEGRAL_W - 1) {1'b0}}
  };
  localparam signed [PROPORTIONAL_SUM_W-1:0] OUT_MAX = {
    {(PROPORTIONAL_SUM_W - OUT_W + 1) {1'b0}}, {(OUT_W - 1) {1'b1}}
  };
  localparam signed [PROPORTIONAL_SUM_W-1:0] OUT_MIN = {
    {(PROPORTIONAL_SUM_W - OUT_W + 1) {1'b1}}, {(OUT_W - 1) {1'b0}}
  };
  localparam signed [STEP_SUM_W-1:0] STEP_LOW = {2'b00, STEP_MIN};
  localparam signed [STEP_SUM_W-1:0] STEP_HIGH = {2'b00, STEP_MAX};

  wire clear = !run || restart;

  // ==========================================================================
  // Stage 1: smoothed error and integral increment
  // ==========================================================================
  // The number of outputs in a beat falls as the step rises, so step noise
  // from beat to beat would bias the mean step. The proportional path is
  // therefore smoothed over about eight beats.
  reg valid_1_reg;
  reg signed [SMOOTH_W-1:0] smooth_reg;
  reg signed [INCREMENT_W-1:0] increment_1_reg;
  reg signed [ENERGY_W-1:0] quad_1_reg;
  reg signed [ENERGY_W-1:0] power_1_reg;

  wire signed [SMOOTH_W-1:0] error_wide = {{SMOOTH_SHIFT{in_error[ERROR_W-1]}}, in_error};
  wire signed [SMOOTH_W-1:0] smooth_next = smooth_reg + error_wide - (smooth_reg >>> SMOOTH_SHIFT);
  wire signed [INCREMENT_W-1:0] error_scaled = {in_error, {FRAC_W{1'b0}}};

  always @(posedge clk) begin
    increment_1_reg <= error_scaled >>> ki_shift;
    quad_1_reg      <= in_quad;
    power_1_reg     <= in_power;
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      valid_1_reg <= 1'b0;
      smooth_reg  <= {SMOOTH_W{1'b0}};
    end else begin
      valid_1_reg <= in_valid;
      if (clear) begin
        smooth_reg <= {SMOOTH_W{1'b0}};
      end else if (in_valid) begin
        smooth_reg <= smooth_next;
      end
    end
  end

  // ==========================================================================
  // Stage 2: integrator and lock averages
  // ==========================================================================
  reg valid_2_reg;
  reg signed [ERROR_W-1:0] proportional_2_reg;
  reg signed [INTEGRAL_W-1:0] integral_reg;
  reg signed [AVERAGE_W-1:0] quad_average_reg;
  reg signed [AVERAGE_W-1:0] power_average_reg;

  wire signed [SUM_W-1:0] integral_sum = {{(SUM_W - INTEGRAL_W) {integral_reg[INTEGRAL_W-1]}},
      integral_reg} + {increment_1_reg[INCREMENT_W-1], increment_1_reg};
  wire signed [INTEGRAL_W-1:0] integral_next =
      (integral_sum > INTEGRAL_MAX) ? INTEGRAL_MAX[INTEGRAL_W-1:0] :
      (integral_sum < INTEGRAL_MIN) ? INTEGRAL_MIN[INTEGRAL_W-1:0] :
      integral_sum[INTEGRAL_W-1:0];

  // Each average settles near 2^10 times an input below 2^25 in magnitude, so
  // 36 bits cannot overflow.
  wire signed [AVERAGE_W-1:0] quad_wide_in = {
    {(AVERAGE_W - ENERGY_W) {quad_1_reg[ENERGY_W-1]}}, quad_1_reg
  };
  wire signed [AVERAGE_W-1:0] power_wide_in = {
    {(AVERAGE_W - ENERGY_W) {power_1_reg[ENERGY_W-1]}}, power_1_reg
  };
  wire signed [AVERAGE_W-1:0] quad_next = quad_average_reg + quad_wide_in -
      (quad_average_reg >>> AVERAGE_SHIFT);
  wire signed [AVERAGE_W-1:0] power_next = power_average_reg + power_wide_in -
      (power_average_reg >>> AVERAGE_SHIFT);

  // Proportional term, scaled by 1/LANES as well as by the smoothing gain
  // The shift leaves at most ERROR_W significant bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SMOOTH_W-1:0] smooth_per_lane = smooth_reg >>> (SMOOTH_SHIFT + LANE_SHIFT);
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ERROR_W-1:0] smooth_narrow = smooth_per_lane[ERROR_W-1:0];

  always @(posedge clk) begin
    proportional_2_reg <= smooth_narrow >>> kp_shift;
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      valid_2_reg       <= 1'b0;
      integral_reg      <= {INTEGRAL_W{1'b0}};
      quad_average_reg  <= {AVERAGE_W{1'b0}};
      power_average_reg <= {AVERAGE_W{1'b0}};
    end else begin
      valid_2_reg <= valid_1_reg;
      if (clear) begin
        integral_reg      <= {INTEGRAL_W{1'b0}};
        quad_average_reg  <= {AVERAGE_W{1'b0}};
        power_average_reg <= {AVERAGE_W{1'b0}};
      end else if (valid_1_reg) begin
        integral_reg      <= integral_next;
        quad_average_reg  <= quad_next;
        power_average_reg <= power_next;
      end
    end
  end

  // ==========================================================================
  // Stage 3: loop output and lock
  // ==========================================================================
  reg signed [OUT_W-1:0] out_reg;
  reg lock_reg;

  wire signed [INTEGRAL_W-FRAC_W-1:0] integral_whole = integral_reg[INTEGRAL_W-1:FRAC_W];
  wire signed [PROPORTIONAL_SUM_W-1:0] out_sum =
      {proportional_2_reg[ERROR_W-1], proportional_2_reg} +
      {{(PROPORTIONAL_SUM_W - OUT_W) {integral_whole[OUT_W-1]}}, integral_whole};
  wire signed [OUT_W-1:0] out_next = (out_sum > OUT_MAX) ? OUT_MAX[OUT_W-1:0] :
      (out_sum < OUT_MIN) ? OUT_MIN[OUT_W-1:0] : out_sum[OUT_W-1:0];

  // Hysteresis: set above 1/128 of the power, cleared below 1/256
  wire signed [COMPARE_W-1:0] quad_wide = {
    {(COMPARE_W - AVERAGE_W) {quad_average_reg[AVERAGE_W-1]}}, quad_average_reg
  };
  wire signed [COMPARE_W-1:0] power_wide = {
    {(COMPARE_W - AVERAGE_W) {power_average_reg[AVERAGE_W-1]}}, power_average_reg
  };
  wire lock_set = (quad_wide <<< 7) > power_wide;
  wire lock_clear = (quad_wide <<< 8) < power_wide;

  always @(posedge clk) begin
    if (!aresetn) begin
      out_reg  <= {OUT_W{1'b0}};
      lock_reg <= 1'b0;
    end else if (clear) begin
      out_reg  <= {OUT_W{1'b0}};
      lock_reg <= 1'b0;
    end else begin
      if (valid_2_reg) begin
        out_reg <= out_next;
      end
      if (lock_set) begin
        lock_reg <= 1'b1;
      end else if (lock_clear) begin
        lock_reg <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Stage 4: step, limited to the legal range
  // ==========================================================================
  reg [STEP_W-1:0] step_reg;

  wire signed [STEP_SUM_W-1:0] step_sum = {2'b00, tim_step} +
      {{(STEP_SUM_W - OUT_W) {out_reg[OUT_W-1]}}, out_reg};

  // The step follows tim_step and the loop output in every cycle, reset
  // included, so it holds no state of its own and needs no reset.
  always @(posedge clk) begin
    if (step_sum < STEP_LOW) begin
      step_reg <= STEP_MIN;
    end else if (step_sum > STEP_HIGH) begin
      step_reg <= STEP_MAX;
    end else begin
      step_reg <= step_sum[STEP_W-1:0];
    end
  end

  assign step = step_reg;
  assign lock = lock_reg;
  assign integral = integral_whole;

endmodule
