// ============================================================================
// pkd_cordic.v : pipelined vectoring CORDIC, angle and magnitude
// ============================================================================
`include "pkd_defines.vh"

module pkd_cordic #(
    parameter IN_W = 13
) (
    input  wire                           clk,
    input  wire                           aresetn,
    input  wire                           in_valid,
    input  wire signed [        IN_W-1:0] in_re,
    input  wire signed [        IN_W-1:0] in_im,
    output wire                           out_valid,
    output wire        [`PKD_PHASE_W-1:0] out_phase,
    output wire        [          IN_W:0] out_mag
);

  // ==========================================================================
  // Widths and constants
  // ==========================================================================
  localparam ITERATIONS = 15;
  localparam GUARD_W = 5;
  localparam ANGLE_FRAC_W = 2;
  localparam W = IN_W + 7;
  localparam ANGLE_W = `PKD_PHASE_W + ANGLE_FRAC_W;
  localparam STAGES = ITERATIONS + 1;
  localparam GAIN_W = 16;

  localparam [ANGLE_W-1:0] HALF_TURN = {2'b10, {(ANGLE_W - 2) {1'b0}}};
  localparam [ANGLE_W-1:0] ANGLE_ROUND = {{(ANGLE_W - 1) {1'b0}}, 1'b1} << (ANGLE_FRAC_W - 1);
  localparam [GAIN_W-1:0] INVERSE_GAIN = 16'd39797;
  localparam [IN_W+GAIN_W:0] MAG_ROUND = {{(IN_W + 1) {1'b0}}, 1'b1, {(GAIN_W - 1) {1'b0}}};

  // Angle constants, full circle 2^18
  function [ANGLE_W-1:0] arctan;
    input integer index;
    begin
      case (index)
        0: arctan = 18'd32768;
        1: arctan = 18'd19344;
        2: arctan = 18'd10221;
        3: arctan = 18'd5188;
        4: arctan = 18'd2604;
        5: arctan = 18'd1303;
        6: arctan = 18'd652;
        7: arctan = 18'd326;
        8: arctan = 18'd163;
        9: arctan = 18'd81;
        10: arctan = 18'd41;
        11: arctan = 18'd20;
        12: arctan = 18'd10;
        13: arctan = 18'd5;
        default: arctan = 18'd3;
      endcase
    end
  endfunction

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================
  reg  [STAGES-1:0] valid_reg;
  wire [STAGES-1:0] valid_next = {valid_reg[STAGES-2:0], in_valid};

  always @(posedge clk) begin
    if (!aresetn) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= valid_next;
    end
  end

  // ==========================================================================
  // Stage 1: half-plane fold and iteration 0
  // ==========================================================================
  wire fold = in_re[IN_W-1];
  wire signed [W-1:0] wide_re = {{(W - IN_W - GUARD_W) {in_re[IN_W-1]}}, in_re, {GUARD_W{1'b0}}};
  wire signed [W-1:0] wide_im = {{(W - IN_W - GUARD_W) {in_im[IN_W-1]}}, in_im, {GUARD_W{1'b0}}};
  wire signed [W-1:0] fold_x = fold ? -wide_re : wide_re;
  wire signed [W-1:0] fold_y = fold ? -wide_im : wide_im;
  wire [ANGLE_W-1:0] fold_z = fold ? HALF_TURN : {ANGLE_W{1'b0}};

  // Iteration registers
  reg signed [W-1:0] x_reg[1:STAGES-1];
  reg signed [W-1:0] y_reg[1:STAGES-1];
  reg [ANGLE_W-1:0] z_reg[1:STAGES-1];

  always @(posedge clk) begin
    if (fold_y[W-1]) begin
      x_reg[1] <= fold_x - fold_y;
      y_reg[1] <= fold_y + fold_x;
      z_reg[1] <= fold_z - arctan(0);
    end else begin
      x_reg[1] <= fold_x + fold_y;
      y_reg[1] <= fold_y - fold_x;
      z_reg[1] <= fold_z + arctan(0);
    end
  end

  // ==========================================================================
  // Stages 2 to 15: one iteration each
  // ==========================================================================
  genvar stage;
  generate
    for (stage = 2; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam integer ITERATION = stage - 1;

      wire signed [W-1:0] x_in = x_reg[stage-1];
      wire signed [W-1:0] y_in = y_reg[stage-1];
      wire [ANGLE_W-1:0] z_in = z_reg[stage-1];

      always @(posedge clk) begin
        if (y_in[W-1]) begin
          x_reg[stage] <= x_in - (y_in >>> ITERATION);
          y_reg[stage] <= y_in + (x_in >>> ITERATION);
          z_reg[stage] <= z_in - arctan(ITERATION);
        end else begin
          x_reg[stage] <= x_in + (y_in >>> ITERATION);
          y_reg[stage] <= y_in - (x_in >>> ITERATION);
          z_reg[stage] <= z_in + arctan(ITERATION);
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Stage 16: angle rounding and gain correction
  // ==========================================================================
  // The fraction bits of the angle, the guard bits and the sign of x (never
  // set) are dropped here, and the low product bits are rounded away.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ANGLE_W-1:0] z_last = z_reg[STAGES-1];
  wire [ANGLE_W-1:0] z_rounded = z_last + ANGLE_ROUND;
  wire signed [W-1:0] x_last = x_reg[STAGES-1];
  wire [IN_W+GAIN_W:0] mag_product;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [IN_W:0] x_scaled = x_last[GUARD_W+:IN_W+1];

  assign mag_product = x_scaled * INVERSE_GAIN + MAG_ROUND;

  reg [`PKD_PHASE_W-1:0] phase_reg;
  reg [IN_W:0] mag_reg;

  always @(posedge clk) begin
    phase_reg <= z_rounded[ANGLE_W-1:ANGLE_FRAC_W];
    mag_reg   <= mag_product[GAIN_W+:IN_W+1];
  end

  assign out_valid = valid_reg[STAGES-1];
  assign out_phase = phase_reg;
  assign out_mag   = mag_reg;

endmodule
