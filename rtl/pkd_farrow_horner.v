// ============================================================================
// pkd_farrow_horner.v : cubic Farrow Horner evaluation, one component
// ============================================================================
`include "pkd_defines.vh"

module pkd_farrow_horner (
    input  wire                         clk,
    input  wire signed [`PKD_SMP_W-1:0] w0,
    input  wire signed [          13:0] w1,
    input  wire signed [          13:0] w2,
    input  wire signed [          12:0] w3,
    input  wire        [          11:0] mu,
    output wire signed [`PKD_SMP_W-1:0] y
);

  // ==========================================================================
  // Widths and constants
  // ==========================================================================
  localparam OUT_W = `PKD_SMP_W;
  localparam W12_W = 14;
  localparam W3_W = 13;
  localparam MU_W = 12;
  localparam ACC_W = 16;
  localparam PROD_W = ACC_W + MU_W + 1;
  localparam SCALE_W = 15;
  localparam SCALED_W = ACC_W + SCALE_W;
  localparam DELTA_W = SCALED_W - 17;
  localparam SUM_W = DELTA_W + 1;

  // 10923 / 2^17 is 1/12 rounded, undoing the factor 6 of the branch
  // coefficients and the guard bit.
  localparam signed [SCALE_W-1:0] ONE_TWELFTH = 15'sd10923;
  localparam signed [PROD_W-1:0] MU_HALF = 2048;
  localparam signed [SCALED_W-1:0] SCALE_HALF = 65536;
  localparam signed [SUM_W-1:0] OUT_MAX = 511;
  localparam signed [SUM_W-1:0] OUT_MIN = -511;

  wire signed [MU_W:0] mu_signed = {1'b0, mu};

  // Each product drops the bits below its binary point, and its top bit is
  // spare because mu is below 1.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] h3_product;
  wire signed [PROD_W-1:0] h2_product;
  wire signed [PROD_W-1:0] h1_product;
  wire signed [SCALED_W-1:0] t_scaled;
  wire signed [SUM_W-1:0] limited;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Stage 1: h2
  // ==========================================================================
  wire signed [ACC_W-1:0] h3 = {{(ACC_W - W3_W - 1) {w3[W3_W-1]}}, w3, 1'b0};
  assign h3_product = h3 * mu_signed + MU_HALF;
  wire signed [ACC_W-1:0] h2_next = h3_product[PROD_W-2:MU_W] + {w2[W12_W-1], w2, 1'b0};

  reg signed [ACC_W-1:0] h2_reg;
  reg signed [W12_W-1:0] w1_1_reg;
  reg signed [OUT_W-1:0] w0_1_reg;
  reg [MU_W-1:0] mu_1_reg;

  always @(posedge clk) begin
    h2_reg   <= h2_next;
    w1_1_reg <= w1;
    w0_1_reg <= w0;
    mu_1_reg <= mu;
  end

  // ==========================================================================
  // Stage 2: h1
  // ==========================================================================
  wire signed [MU_W:0] mu_1_signed = {1'b0, mu_1_reg};
  assign h2_product = h2_reg * mu_1_signed + MU_HALF;
  wire signed [ACC_W-1:0] h1_next = h2_product[PROD_W-2:MU_W] + {w1_1_reg[W12_W-1], w1_1_reg, 1'b0};

  reg signed [ACC_W-1:0] h1_reg;
  reg signed [OUT_W-1:0] w0_2_reg;
  reg [MU_W-1:0] mu_2_reg;

  always @(posedge clk) begin
    h1_reg   <= h1_next;
    w0_2_reg <= w0_1_reg;
    mu_2_reg <= mu_1_reg;
  end

  // ==========================================================================
  // Stage 3: t
  // ==========================================================================
  wire signed [MU_W:0] mu_2_signed = {1'b0, mu_2_reg};
  assign h1_product = h1_reg * mu_2_signed + MU_HALF;
  wire signed [ACC_W-1:0] t_next = h1_product[PROD_W-2:MU_W];

  reg signed  [ACC_W-1:0] t_reg;
  reg signed  [OUT_W-1:0] w0_3_reg;

  always @(posedge clk) begin
    t_reg    <= t_next;
    w0_3_reg <= w0_2_reg;
  end

  // ==========================================================================
  // Stage 4: scale by 1/12
  // ==========================================================================
  assign t_scaled = t_reg * ONE_TWELFTH + SCALE_HALF;
  wire signed [DELTA_W-1:0] delta_next = t_scaled[SCALED_W-1:17];

  reg signed  [DELTA_W-1:0] delta_reg;
  reg signed  [  OUT_W-1:0] w0_4_reg;

  always @(posedge clk) begin
    delta_reg <= delta_next;
    w0_4_reg  <= w0_3_reg;
  end

  // ==========================================================================
  // Stage 5: add the base sample and saturate
  // ==========================================================================
  wire signed [SUM_W-1:0] sum = {{(SUM_W - OUT_W) {w0_4_reg[OUT_W-1]}}, w0_4_reg} +
      {delta_reg[DELTA_W-1], delta_reg};
  assign limited = (sum > OUT_MAX) ? OUT_MAX : (sum < OUT_MIN) ? OUT_MIN : sum;

  reg signed [OUT_W-1:0] y_reg;

  always @(posedge clk) begin
    y_reg <= limited[OUT_W-1:0];
  end

  assign y = y_reg;

endmodule
