// ============================================================================
// pkd_em_prior_chk.sv : prior variance saturation assertions
// ============================================================================
`include "pkd_defines.vh"

module pkd_em_prior_chk (
    input logic               clk,
    input logic signed [33:0] var_19,
    input logic        [19:0] var_limited
);

  localparam logic signed [33:0] A_MAX = (34'sd1 <<< 20) - 34'sd1;

  // ==========================================================================
  // Prior variance in U9.11
  // ==========================================================================
  // a = min(max((an19 + 2^7) >> 8, 0), 2^20 - 1) for every record, so a V1
  // from a small N0 saturates a instead of wrapping it.
  logic signed [33:0] var_rounded;
  logic        [19:0] expected;

  always_comb begin
    var_rounded = (var_19 + 34'sd128) >>> 8;
    if (var_rounded < 0) begin
      expected = '0;
    end else if (var_rounded > A_MAX) begin
      expected = '1;
    end else begin
      expected = var_rounded[19:0];
    end
  end

  prior_variance_saturates :
  assert property (@(posedge clk) !$isunknown(var_19) |-> var_limited == expected);

endmodule

bind pkd_em_prior pkd_em_prior_chk u_pkd_em_prior_chk (
    .clk        (clk),
    .var_19     (p6_var_reg),
    .var_limited(var_limited)
);
