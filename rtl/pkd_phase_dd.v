// ============================================================================
// pkd_phase_dd.v : decision-directed error in the equalizer frame
// ============================================================================
`include "pkd_defines.vh"

module pkd_phase_dd #(
    parameter LANES = 16
) (
    input  wire                           clk,
    input  wire                           aresetn,
    input  wire                           s_valid,
    input  wire [           48*LANES-1:0] s_data,
    input  wire [           48*LANES-1:0] s_decision,
    input  wire [           32*LANES-1:0] s_phase,
    // Only the grid fields of the tag are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [         `PKD_TAG_W-1:0] s_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                           s_reg_valid,
    input  wire [      `PKD_EQ_REG_W-1:0] s_regressor,
    input  wire [                   15:0] s_reg_phase,
    input  wire [                    1:0] sync_hypothesis,
    input  wire [                    5:0] ref_scale,
    output wire                           m_dd_valid,
    output wire                           m_dd_pilot,
    output wire [`PKD_EQ_ERROR_BUS_W-1:0] m_dd_error,
    output wire [      `PKD_EQ_REG_W-1:0] m_dd_regressor
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam SYM_W = `PKD_SYM_W;
  localparam CPX_W = `PKD_SYM_CPX_W;
  localparam PHASE_W = `PKD_PHASE_W;
  localparam LANE_W = `PKD_LANE_W;
  localparam LANE_BITS = $clog2(LANES);
  localparam DIFF_W = SYM_W + 1;
  localparam ERROR_W = `PKD_EQ_ERROR_W;
  localparam TRIG_W = 16;
  localparam ROTATE_SHIFT = 15;
  localparam REG_W = `PKD_EQ_REG_W;
  localparam integer LAST_LANE_VALUE = LANES - 1;
  localparam [LANE_BITS-1:0] LAST_LANE = LAST_LANE_VALUE[LANE_BITS-1:0];
  localparam signed [SYM_W-1:0] KNOWN_AMP = `PKD_QPSK_AMP;
  localparam SCALE_SHIFT = 9;
  localparam SCALED_W = SYM_W + 7;
  localparam signed [SCALED_W-1:0] SCALE_HALF = 1 << (SCALE_SHIFT - 1);
  localparam OFFSET_W = SCALED_W - SCALE_SHIFT;

  localparam signed [ERROR_W-1:0] ERROR_MAX = {1'b0, {(ERROR_W - 1) {1'b1}}};
  localparam signed [ERROR_W-1:0] ERROR_MIN = {1'b1, {(ERROR_W - 1) {1'b0}}};

  // --------------------------------------------------------------------------
  // Stage 1: symbol of the regressor lane and its point
  // --------------------------------------------------------------------------
  wire               grid = s_tag[`PKD_TAG_GRID];
  // Lane fields are sized for 16 lanes, and a smaller build reads the low bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANE_W-1:0]  grid_lane_tag = s_tag[`PKD_TAG_GRID_LANE];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LANE_BITS-1:0] reg_lane = grid ? grid_lane_tag[LANE_BITS-1:0] : LAST_LANE;
  wire [3:0]         known_codes = {s_tag[`PKD_TAG_GRID_SYM_Y], s_tag[`PKD_TAG_GRID_SYM_X]};

  reg                    d1_valid_reg;
  reg                    d1_pilot_reg;
  reg  [            1:0] d1_hypothesis_reg;
  reg  [      REG_W-1:0] d1_regressor_reg;
  reg  [            5:0] d1_scale_reg;
  reg  [    PHASE_W-1:0] d1_angle_reg     [0:1];
  reg signed [SYM_W-1:0] d1_point_i_reg   [0:1];
  reg signed [SYM_W-1:0] d1_point_q_reg   [0:1];
  reg signed [SYM_W-1:0] d1_symbol_i_reg  [0:1];
  reg signed [SYM_W-1:0] d1_symbol_q_reg  [0:1];

  always @(posedge clk) begin
    if (!aresetn) begin
      d1_valid_reg <= 1'b0;
    end else begin
      d1_valid_reg <= s_valid && s_reg_valid;
    end
  end

  always @(posedge clk) begin
    d1_pilot_reg      <= grid;
    d1_hypothesis_reg <= sync_hypothesis;
    d1_regressor_reg  <= s_regressor;
    d1_scale_reg      <= ref_scale;
  end

  genvar pol;

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_reference
      localparam BASE = pol * LANES;

      wire [  LANES*CPX_W-1:0] pol_data = s_data[BASE*CPX_W+:LANES*CPX_W];
      wire [  LANES*CPX_W-1:0] pol_decision = s_decision[BASE*CPX_W+:LANES*CPX_W];
      wire [LANES*PHASE_W-1:0] pol_phase = s_phase[BASE*PHASE_W+:LANES*PHASE_W];
      wire [        CPX_W-1:0] symbol = pol_data[reg_lane*CPX_W+:CPX_W];
      wire [        CPX_W-1:0] decided = pol_decision[reg_lane*CPX_W+:CPX_W];
      wire [      PHASE_W-1:0] final_phase = pol_phase[reg_lane*PHASE_W+:PHASE_W];
      wire [              1:0] code = known_codes[2*pol+:2];

      wire signed [SYM_W-1:0] point_i = grid ? (code[0] ? KNOWN_AMP : -KNOWN_AMP) : decided[SYM_W-1:0];
      wire signed [SYM_W-1:0] point_q = grid ? (code[1] ? KNOWN_AMP : -KNOWN_AMP) : decided[CPX_W-1:SYM_W];

      always @(posedge clk) begin
        d1_point_i_reg[pol]  <= point_i;
        d1_point_q_reg[pol]  <= point_q;
        d1_symbol_i_reg[pol] <= symbol[SYM_W-1:0];
        d1_symbol_q_reg[pol] <= symbol[CPX_W-1:SYM_W];
        d1_angle_reg[pol]    <= final_phase + s_reg_phase;
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Stage 2: scaled reference and error
  // --------------------------------------------------------------------------
  // The scale is registered with the row in stage 1 and applied here, to keep
  // the multipliers off the dd_ref_scale input path.
  reg signed [DIFF_W-1:0] d2_error_i_reg[0:1];
  reg signed [DIFF_W-1:0] d2_error_q_reg[0:1];

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_error
      wire signed [SYM_W-1:0] point_i = d1_point_i_reg[pol];
      wire signed [SYM_W-1:0] point_q = d1_point_q_reg[pol];
      wire signed [SYM_W-1:0] z_i = d1_symbol_i_reg[pol];
      wire signed [SYM_W-1:0] z_q = d1_symbol_q_reg[pol];

      // Reference scaled by 1 + F/512
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [SCALED_W-1:0] scaled_i = point_i * $signed({1'b0, d1_scale_reg}) + SCALE_HALF;
      wire signed [SCALED_W-1:0] scaled_q = point_q * $signed({1'b0, d1_scale_reg}) + SCALE_HALF;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [OFFSET_W-1:0] offset_i = scaled_i[SCALED_W-1:SCALE_SHIFT];
      wire signed [OFFSET_W-1:0] offset_q = scaled_q[SCALED_W-1:SCALE_SHIFT];
      wire signed [DIFF_W-1:0] ref_i = {point_i[SYM_W-1], point_i} + {{(DIFF_W - OFFSET_W) {offset_i[OFFSET_W-1]}}, offset_i};
      wire signed [DIFF_W-1:0] ref_q = {point_q[SYM_W-1], point_q} + {{(DIFF_W - OFFSET_W) {offset_q[OFFSET_W-1]}}, offset_q};

      always @(posedge clk) begin
        d2_error_i_reg[pol] <= {z_i[SYM_W-1], z_i} - ref_i;
        d2_error_q_reg[pol] <= {z_q[SYM_W-1], z_q} - ref_q;
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Stages 2 to 5: rotation back by the carrier and NCO phases
  // --------------------------------------------------------------------------
  localparam ROTATE_DELAY = 4;

  reg [ROTATE_DELAY:1] valid_pipe_reg;
  reg pilot_pipe_reg[2:ROTATE_DELAY+1];
  reg [1:0] hypothesis_pipe_reg[2:ROTATE_DELAY+1];
  reg [REG_W-1:0] regressor_pipe_reg[2:ROTATE_DELAY+1];
  reg signed [DIFF_W-1:0] d3_error_i_reg[0:1];
  reg signed [DIFF_W-1:0] d3_error_q_reg[0:1];

  always @(posedge clk) begin
    if (!aresetn) begin
      valid_pipe_reg <= {ROTATE_DELAY{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[ROTATE_DELAY-1:1], d1_valid_reg};
    end
  end

  integer stage;

  always @(posedge clk) begin
    pilot_pipe_reg[2]      <= d1_pilot_reg;
    hypothesis_pipe_reg[2] <= d1_hypothesis_reg;
    regressor_pipe_reg[2]  <= d1_regressor_reg;
    for (stage = 3; stage <= ROTATE_DELAY + 1; stage = stage + 1) begin
      pilot_pipe_reg[stage]      <= pilot_pipe_reg[stage-1];
      hypothesis_pipe_reg[stage] <= hypothesis_pipe_reg[stage-1];
      regressor_pipe_reg[stage]  <= regressor_pipe_reg[stage-1];
    end
  end

  wire signed [ERROR_W-1:0] rotated_i[0:1];
  wire signed [ERROR_W-1:0] rotated_q[0:1];

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_rotate
      wire signed [TRIG_W-1:0] cosine;
      wire signed [TRIG_W-1:0] sine;

      pkd_sincos #(
          .OUT_W(TRIG_W)
      ) u_sincos (
          .clk    (clk),
          .phase  (d1_angle_reg[pol]),
          .cos_out(cosine),
          .sin_out(sine)
      );

      always @(posedge clk) begin
        d3_error_i_reg[pol] <= d2_error_i_reg[pol];
        d3_error_q_reg[pol] <= d2_error_q_reg[pol];
      end

      pkd_cmul #(
          .A_W  (DIFF_W),
          .B_W  (TRIG_W),
          .P_W  (ERROR_W),
          .SHIFT(ROTATE_SHIFT)
      ) u_cmul (
          .clk (clk),
          .a_re(d3_error_i_reg[pol]),
          .a_im(d3_error_q_reg[pol]),
          .b_re(cosine),
          .b_im(sine),
          .p_re(rotated_i[pol]),
          .p_im(rotated_q[pol])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Stage 6: conjugation and swap of frame sync undone
  // --------------------------------------------------------------------------
  localparam LAST = ROTATE_DELAY + 1;

  wire swap = hypothesis_pipe_reg[LAST][0];
  wire conjugate = hypothesis_pipe_reg[LAST][1];

  function [ERROR_W-1:0] negate_sat;
    input [ERROR_W-1:0] value;
    begin
      if (value == ERROR_MIN) begin
        negate_sat = ERROR_MAX;
      end else begin
        negate_sat = ~value + 1'b1;
      end
    end
  endfunction

  reg                              out_valid_reg;
  reg                              out_pilot_reg;
  reg [`PKD_EQ_ERROR_BUS_W-1:0] out_error_reg;
  reg [REG_W-1:0]                  out_regressor_reg;

  wire [2*ERROR_W-1:0] frame_error[0:1];

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_frame
      assign frame_error[pol] = {
        conjugate ? negate_sat(rotated_q[pol]) : rotated_q[pol], rotated_i[pol]
      };
    end
  endgenerate

  always @(posedge clk) begin
    if (!aresetn) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= valid_pipe_reg[ROTATE_DELAY];
    end
  end

  always @(posedge clk) begin
    if (valid_pipe_reg[ROTATE_DELAY]) begin
      out_pilot_reg     <= pilot_pipe_reg[LAST];
      out_regressor_reg <= regressor_pipe_reg[LAST];
      out_error_reg     <= swap ? {frame_error[0], frame_error[1]} : {frame_error[1], frame_error[0]};
    end
  end

  assign m_dd_valid     = out_valid_reg;
  assign m_dd_pilot     = out_pilot_reg;
  assign m_dd_error     = out_error_reg;
  assign m_dd_regressor = out_regressor_reg;

endmodule
