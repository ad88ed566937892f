// ============================================================================
// pkd_cmul.v : pipelined complex multiplier, rounded and saturated
// ============================================================================
`include "pkd_defines.vh"

module pkd_cmul #(
    parameter A_W   = 16,
    parameter B_W   = 16,
    parameter P_W   = 16,
    parameter SHIFT = 14
) (
    input  wire                  clk,
    input  wire signed [A_W-1:0] a_re,
    input  wire signed [A_W-1:0] a_im,
    input  wire signed [B_W-1:0] b_re,
    input  wire signed [B_W-1:0] b_im,
    output wire signed [P_W-1:0] p_re,
    output wire signed [P_W-1:0] p_im
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam PROD_W = A_W + B_W;
  localparam SUM_W = PROD_W + 2;
  localparam OUT_FULL_W = SUM_W - SHIFT;

  // --------------------------------------------------------------------------
  // Stage 1: partial products
  // --------------------------------------------------------------------------
  reg signed [PROD_W-1:0] prod_rr_reg;
  reg signed [PROD_W-1:0] prod_ii_reg;
  reg signed [PROD_W-1:0] prod_ri_reg;
  reg signed [PROD_W-1:0] prod_ir_reg;

  always @(posedge clk) begin
    prod_rr_reg <= a_re * b_re;
    prod_ii_reg <= a_im * b_im;
    prod_ri_reg <= a_re * b_im;
    prod_ir_reg <= a_im * b_re;
  end

  // --------------------------------------------------------------------------
  // Stage 2: sums, rounding and saturation
  // --------------------------------------------------------------------------
  wire signed [SUM_W-1:0] round_const;
  wire signed [SUM_W-1:0] wide_rr = {{2{prod_rr_reg[PROD_W-1]}}, prod_rr_reg};
  wire signed [SUM_W-1:0] wide_ii = {{2{prod_ii_reg[PROD_W-1]}}, prod_ii_reg};
  wire signed [SUM_W-1:0] wide_ri = {{2{prod_ri_reg[PROD_W-1]}}, prod_ri_reg};
  wire signed [SUM_W-1:0] wide_ir = {{2{prod_ir_reg[PROD_W-1]}}, prod_ir_reg};
  // The bits below SHIFT are rounded away.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] sum_re;
  wire signed [SUM_W-1:0] sum_im;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [OUT_FULL_W-1:0] shifted_re;
  wire signed [OUT_FULL_W-1:0] shifted_im;
  wire signed [P_W-1:0] sat_re;
  wire signed [P_W-1:0] sat_im;

  generate
    if (SHIFT > 0) begin : g_round
      assign round_const = {{(SUM_W - SHIFT) {1'b0}}, 1'b1, {(SHIFT - 1) {1'b0}}};
    end else begin : g_no_round
      assign round_const = {SUM_W{1'b0}};
    end
  endgenerate

  assign sum_re = wide_rr - wide_ii + round_const;
  assign sum_im = wide_ri + wide_ir + round_const;
  assign shifted_re = sum_re[SUM_W-1:SHIFT];
  assign shifted_im = sum_im[SUM_W-1:SHIFT];

  // The upper bits must all equal the sign bit, or the value is clamped.
  generate
    if (OUT_FULL_W > P_W) begin : g_saturate
      localparam EXTRA_W = OUT_FULL_W - P_W + 1;
      localparam signed [P_W-1:0] MAX_VALUE = {1'b0, {(P_W - 1) {1'b1}}};
      localparam signed [P_W-1:0] MIN_VALUE = {1'b1, {(P_W - 1) {1'b0}}};

      wire [EXTRA_W-1:0] top_re = shifted_re[OUT_FULL_W-1:P_W-1];
      wire [EXTRA_W-1:0] top_im = shifted_im[OUT_FULL_W-1:P_W-1];
      wire fits_re = (&top_re) | ~(|top_re);
      wire fits_im = (&top_im) | ~(|top_im);

      wire signed [P_W-1:0] clamp_re = shifted_re[OUT_FULL_W-1] ? MIN_VALUE : MAX_VALUE;
      wire signed [P_W-1:0] clamp_im = shifted_im[OUT_FULL_W-1] ? MIN_VALUE : MAX_VALUE;

      assign sat_re = fits_re ? shifted_re[P_W-1:0] : clamp_re;
      assign sat_im = fits_im ? shifted_im[P_W-1:0] : clamp_im;
    end else if (OUT_FULL_W < P_W) begin : g_extend
      assign sat_re = {{(P_W - OUT_FULL_W) {shifted_re[OUT_FULL_W-1]}}, shifted_re};
      assign sat_im = {{(P_W - OUT_FULL_W) {shifted_im[OUT_FULL_W-1]}}, shifted_im};
    end else begin : g_exact
      assign sat_re = shifted_re;
      assign sat_im = shifted_im;
    end
  endgenerate

  reg signed [P_W-1:0] p_re_reg;
  reg signed [P_W-1:0] p_im_reg;

  always @(posedge clk) begin
    p_re_reg <= sat_re;
    p_im_reg <= sat_im;
  end

  assign p_re = p_re_reg;
  assign p_im = p_im_reg;

endmodule
