// ============================================================================
// pkd_em_prior.v : phase prior of one lane
// ============================================================================
`include "pkd_defines.vh"

module pkd_em_prior #(
    parameter LANE = 0
) (
    input  wire                    clk,
    input  wire [             7:0] block_ofs,
    input  wire                    split,
    input  wire [             3:0] split_lane,
    input  wire [  `PKD_REC_W-1:0] rec_head,
    input  wire [  `PKD_REC_W-1:0] rec_next,
    output wire                    use_next,
    output wire [`PKD_PHASE_W-1:0] mean_x,
    output wire [`PKD_PHASE_W-1:0] mean_y,
    output wire [            17:0] var_norm,
    output wire [            14:0] var_turn
);

  // ==========================================================================
  // Widths and constants
  // ==========================================================================
  localparam PHASE_W = `PKD_PHASE_W;
  localparam COEF_W = 24;
  localparam POS_W = 9;
  localparam J_W = 32;
  localparam A_W = 33;
  localparam Q_W = 16;
  localparam VAR_W = 15;
  localparam V2_W = `PKD_REC_V2_W;
  localparam V2R_W = V2_W - 8;
  localparam HV_W = 3;
  localparam A11_W = 20;
  localparam EA_W = 3;

  localparam [POS_W-1:0] LANE_POS = LANE;
  localparam [3:0] LANE_INDEX = LANE;

  // 2/π in U0.16, because one radian is 2/π quarter turns of 2^14 steps
  localparam [15:0] TWO_OVER_PI = 16'd41722;

  // ==========================================================================
  // Stage 1: position and record
  // ==========================================================================
  // The row's second block starts at its grid lane, which does not depend on
  // P, so both sides of an epoch flip split the same way.
  wire [4:0] past_pilot = {1'b0, LANE_INDEX} - {1'b0, split_lane};
  wire in_next = split && !past_pilot[4];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POS_W-1:0] position = {1'b0, block_ofs} + LANE_POS;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] symbol_pos = in_next ? {4'd0, past_pilot[3:0]} : position[7:0];

  // Sequence, generation, epoch and LLR scale are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`PKD_REC_W-1:0] record = in_next ? rec_next : rec_head;
  /* verilator lint_on UNUSEDSIGNAL */

  reg p1_next_reg;
  reg [7:0] p1_pos_reg;
  reg [PHASE_W-1:0] p1_mean_x_reg;
  reg [PHASE_W-1:0] p1_delta_x_reg;
  reg [PHASE_W-1:0] p1_mean_y_reg;
  reg [PHASE_W-1:0] p1_delta_y_reg;
  reg [COEF_W-1:0] p1_j0_reg;
  reg [COEF_W-1:0] p1_j1_reg;
  reg [COEF_W-1:0] p1_v0_reg;
  reg [COEF_W-1:0] p1_v1_reg;
  reg [V2_W-1:0] p1_v2_reg;

  // A lane of the head block lies below P, so 8 bits hold its position.
  always @(posedge clk) begin
    p1_next_reg    <= in_next;
    p1_pos_reg     <= symbol_pos;
    p1_mean_x_reg  <= record[`PKD_REC_MEAN_X];
    p1_delta_x_reg <= record[`PKD_REC_DELTA_X];
    p1_mean_y_reg  <= record[`PKD_REC_MEAN_Y];
    p1_delta_y_reg <= record[`PKD_REC_DELTA_Y];
    p1_j0_reg      <= record[`PKD_REC_J0];
    p1_j1_reg      <= record[`PKD_REC_J1];
    p1_v0_reg      <= record[`PKD_REC_V0];
    p1_v1_reg      <= record[`PKD_REC_V1];
    p1_v2_reg      <= record[`PKD_REC_V2];
  end

  // ==========================================================================
  // Stage 2: interpolation and variance products
  // ==========================================================================
  // Each product is formed as two partial products, one for each half of
  // the position, and summed in the next stage.
  localparam HALF_W = 4;
  localparam PART_W = COEF_W + HALF_W;

  wire [HALF_W-1:0] pos_low = p1_pos_reg[HALF_W-1:0];
  wire [HALF_W-1:0] pos_high = p1_pos_reg[7:HALF_W];

  reg p2_next_reg;
  reg [PART_W-1:0] p2_gain_low_reg;
  reg [PART_W-1:0] p2_gain_high_reg;
  reg [COEF_W-1:0] p2_j0_reg;
  reg [PART_W-1:0] p2_linear_low_reg;
  reg [PART_W-1:0] p2_linear_high_reg;
  reg [COEF_W-1:0] p2_v0_reg;
  reg [V2_W-1:0] p2_v2_reg;
  reg [PHASE_W-1:0] p2_mean_x_reg;
  reg [PHASE_W-1:0] p2_delta_x_reg;
  reg [PHASE_W-1:0] p2_mean_y_reg;
  reg [PHASE_W-1:0] p2_delta_y_reg;

  always @(posedge clk) begin
    p2_next_reg        <= p1_next_reg;
    p2_gain_low_reg    <= pos_low * p1_j1_reg;
    p2_gain_high_reg   <= pos_high * p1_j1_reg;
    p2_j0_reg          <= p1_j0_reg;
    p2_linear_low_reg  <= pos_low * p1_v1_reg;
    p2_linear_high_reg <= pos_high * p1_v1_reg;
    p2_v0_reg          <= p1_v0_reg;
    p2_v2_reg          <= p1_v2_reg;
    p2_mean_x_reg      <= p1_mean_x_reg;
    p2_delta_x_reg     <= p1_delta_x_reg;
    p2_mean_y_reg      <= p1_mean_y_reg;
    p2_delta_y_reg     <= p1_delta_y_reg;
  end

  // ==========================================================================
  // Stage 3: interpolation gain and linear variance
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire [J_W-1:0] gain_full = {p2_gain_high_reg, {HALF_W{1'b0}}} + {4'd0, p2_gain_low_reg}
                           + {8'd0, p2_j0_reg} + 32'd256;
  /* verilator lint_on UNUSEDSIGNAL */
  wire gain_over = |gain_full[J_W-1:9+Q_W];
  wire [Q_W-1:0] gain_q = gain_over ? {Q_W{1'b1}} : gain_full[9+:Q_W];

  wire [A_W-1:0] linear_var = {1'b0, p2_linear_high_reg, {HALF_W{1'b0}}} + {5'd0, p2_linear_low_reg}
                            + {9'd0, p2_v0_reg};

  // V2 rounded to U11.11 and split into a 16-bit mantissa and a shift hV
  /* verilator lint_off UNUSEDSIGNAL */
  wire [V2_W:0] v2_rounded = {1'b0, p2_v2_reg} + 31'd128;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [V2R_W-1:0] v2_r = v2_rounded[8+:V2R_W];
  reg [HV_W-1:0] v2_shift;
  // A normalized value leaves the top bits zero.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [V2R_W-1:0] v2_shifted;
  integer v2_position;
  integer v2_shift_value;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    v2_shift = {HV_W{1'b0}};
    v2_shift_value = 0;
    for (v2_position = Q_W; v2_position < V2R_W; v2_position = v2_position + 1) begin
      if (v2_r[v2_position]) begin
        v2_shift_value = v2_position - Q_W + 1;
        v2_shift = v2_shift_value[HV_W-1:0];
      end
    end
    v2_shifted = v2_r >> v2_shift;
  end

  wire [Q_W-1:0] v2_q = v2_shifted[Q_W-1:0];

  reg p3_next_reg;
  reg [Q_W-1:0] p3_gain_reg;
  reg [A_W-1:0] p3_linear_reg;
  reg [Q_W-1:0] p3_v2_reg;
  reg [HV_W-1:0] p3_v2_shift_reg;
  reg [PHASE_W-1:0] p3_mean_x_reg;
  reg [PHASE_W-1:0] p3_delta_x_reg;
  reg [PHASE_W-1:0] p3_mean_y_reg;
  reg [PHASE_W-1:0] p3_delta_y_reg;

  always @(posedge clk) begin
    p3_next_reg     <= p2_next_reg;
    p3_gain_reg     <= gain_q;
    p3_linear_reg   <= linear_var;
    p3_v2_reg       <= v2_q;
    p3_v2_shift_reg <= v2_shift;
    p3_mean_x_reg   <= p2_mean_x_reg;
    p3_delta_x_reg  <= p2_delta_x_reg;
    p3_mean_y_reg   <= p2_mean_y_reg;
    p3_delta_y_reg  <= p2_delta_y_reg;
  end

  // ==========================================================================
  // Stage 4: prior means and squared gain
  // ==========================================================================
  wire signed [Q_W:0] gain_signed = {1'b0, p3_gain_reg};
  wire signed [PHASE_W-1:0] delta_x = p3_delta_x_reg;
  wire signed [PHASE_W-1:0] delta_y = p3_delta_y_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [32:0] mean_x_full = gain_signed * delta_x + $signed(
      {2'b00, p3_mean_x_reg, 15'h4000}
  );
  wire signed [32:0] mean_y_full = gain_signed * delta_y + $signed(
      {2'b00, p3_mean_y_reg, 15'h4000}
  );
  wire [32:0] gain_sq_full = p3_gain_reg * p3_gain_reg + 33'h4000;
  /* verilator lint_on UNUSEDSIGNAL */
  wire gain_sq_over = |gain_sq_full[32:15+Q_W];
  wire [Q_W-1:0] gain_sq = gain_sq_over ? {Q_W{1'b1}} : gain_sq_full[15+:Q_W];

  reg p4_next_reg;
  reg [PHASE_W-1:0] p4_mean_x_reg;
  reg [PHASE_W-1:0] p4_mean_y_reg;
  reg [Q_W-1:0] p4_gain_sq_reg;
  reg [Q_W-1:0] p4_v2_reg;
  reg [HV_W-1:0] p4_v2_shift_reg;
  reg [A_W-1:0] p4_linear_reg;

  always @(posedge clk) begin
    p4_next_reg     <= p3_next_reg;
    p4_mean_x_reg   <= mean_x_full[15+:PHASE_W];
    p4_mean_y_reg   <= mean_y_full[15+:PHASE_W];
    p4_gain_sq_reg  <= gain_sq;
    p4_v2_reg       <= p3_v2_reg;
    p4_v2_shift_reg <= p3_v2_shift_reg;
    p4_linear_reg   <= p3_linear_reg;
  end

  // ==========================================================================
  // Stage 5: quadratic variance term
  // ==========================================================================
  reg [31:0] p5_quad_reg;
  reg [HV_W-1:0] p5_v2_shift_reg;
  reg [A_W-1:0] p5_linear_reg;

  always @(posedge clk) begin
    p5_quad_reg     <= p4_gain_sq_reg * p4_v2_reg;
    p5_v2_shift_reg <= p4_v2_shift_reg;
    p5_linear_reg   <= p4_linear_reg;
  end

  // ==========================================================================
  // Stage 6: normalized variance in units of 2^-19
  // ==========================================================================
  // Jsq·V2m·2^hV is below 2^38, so 39 bits hold it with the rounding term.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [38:0] quad_rounded = ({7'd0, p5_quad_reg} << p5_v2_shift_reg) + 39'd64;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [A_W:0] var_19 = $signed({1'b0, p5_linear_reg}) - $signed({2'd0, quad_rounded[38:7]});

  reg signed [A_W:0] p6_var_reg;

  always @(posedge clk) begin
    p6_var_reg <= var_19;
  end

  // ==========================================================================
  // Stage 7: variance in U4.11
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [A_W:0] var_rounded = p6_var_reg + 34'sd128;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [A_W-8:0] var_11 = var_rounded[A_W:8];
  /* verilator lint_on UNUSEDSIGNAL */
  wire var_negative = var_11[A_W-8];
  wire var_over = |var_11[A_W-9:A11_W];

  // a in U9.11, then a 15-bit mantissa am and a shift ea
  reg [A11_W-1:0] var_limited;
  reg [EA_W-1:0] var_shift;
  // A normalized value leaves the top bits zero.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [A11_W-1:0] var_shifted;
  integer var_position;
  integer var_shift_value;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    if (var_negative) begin
      var_limited = {A11_W{1'b0}};
    end else if (var_over) begin
      var_limited = {A11_W{1'b1}};
    end else begin
      var_limited = var_11[A11_W-1:0];
    end
    var_shift = {EA_W{1'b0}};
    var_shift_value = 0;
    for (var_position = VAR_W; var_position < A11_W; var_position = var_position + 1) begin
      if (var_limited[var_position]) begin
        var_shift_value = var_position - VAR_W + 1;
        var_shift = var_shift_value[EA_W-1:0];
      end
    end
    var_shifted = var_limited >> var_shift;
  end

  reg [VAR_W-1:0] p7_var_reg;
  reg [ EA_W-1:0] p7_shift_reg;

  always @(posedge clk) begin
    p7_var_reg   <= var_shifted[VAR_W-1:0];
    p7_shift_reg <= var_shift;
  end

  // ==========================================================================
  // Stage 8: variance scaled to phase steps
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] turn_full = p7_var_reg * TWO_OVER_PI + 32'h8000;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [VAR_W-1:0] p8_var_reg;
  reg [EA_W-1:0] p8_shift_reg;
  reg [VAR_W-1:0] p8_turn_reg;

  always @(posedge clk) begin
    p8_var_reg   <= p7_var_reg;
    p8_shift_reg <= p7_shift_reg;
    p8_turn_reg  <= turn_full[16+:VAR_W];
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign use_next = p4_next_reg;
  assign mean_x   = p4_mean_x_reg;
  assign mean_y   = p4_mean_y_reg;
  assign var_norm = {p8_shift_reg, p8_var_reg};
  assign var_turn = p8_turn_reg;

endmodule
