// ============================================================================
// pkd_gardner_sum.v : pipelined sum of 32 detector terms
// ============================================================================

module pkd_gardner_sum #(
    parameter IN_W = 22
) (
    input  wire                      clk,
    input  wire        [32*IN_W-1:0] in_terms,
    output wire signed [   IN_W+4:0] out_sum
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam TERMS = 32;
  localparam W1 = IN_W + 1;
  localparam W2 = IN_W + 2;
  localparam W3 = IN_W + 3;
  localparam W4 = IN_W + 4;
  localparam W5 = IN_W + 5;

  genvar k;

  // ==========================================================================
  // Levels 1 and 2, registered
  // ==========================================================================
  reg signed [W2-1:0] quarter_reg[0:TERMS/4-1];

  generate
    for (k = 0; k < TERMS / 4; k = k + 1) begin : g_quarter
      wire signed [IN_W-1:0] term_0 = in_terms[(4*k+0)*IN_W+:IN_W];
      wire signed [IN_W-1:0] term_1 = in_terms[(4*k+1)*IN_W+:IN_W];
      wire signed [IN_W-1:0] term_2 = in_terms[(4*k+2)*IN_W+:IN_W];
      wire signed [IN_W-1:0] term_3 = in_terms[(4*k+3)*IN_W+:IN_W];
      wire signed [  W1-1:0] pair_0 = {term_0[IN_W-1], term_0} + {term_1[IN_W-1], term_1};
      wire signed [  W1-1:0] pair_1 = {term_2[IN_W-1], term_2} + {term_3[IN_W-1], term_3};

      always @(posedge clk) begin
        quarter_reg[k] <= {pair_0[W1-1], pair_0} + {pair_1[W1-1], pair_1};
      end
    end
  endgenerate

  // ==========================================================================
  // Levels 3 and 4, registered
  // ==========================================================================
  reg signed [W4-1:0] half_reg[0:1];

  generate
    for (k = 0; k < 2; k = k + 1) begin : g_half
      wire signed [W3-1:0] pair_0 = {quarter_reg[4*k+0][W2-1], quarter_reg[4*k+0]} +
          {quarter_reg[4*k+1][W2-1], quarter_reg[4*k+1]};
      wire signed [W3-1:0] pair_1 = {quarter_reg[4*k+2][W2-1], quarter_reg[4*k+2]} +
          {quarter_reg[4*k+3][W2-1], quarter_reg[4*k+3]};

      always @(posedge clk) begin
        half_reg[k] <= {pair_0[W3-1], pair_0} + {pair_1[W3-1], pair_1};
      end
    end
  endgenerate

  // ==========================================================================
  // Level 5, registered
  // ==========================================================================
  reg signed [W5-1:0] sum_reg;

  always @(posedge clk) begin
    sum_reg <= {half_reg[0][W4-1], half_reg[0]} + {half_reg[1][W4-1], half_reg[1]};
  end

  assign out_sum = sum_reg;

endmodule
