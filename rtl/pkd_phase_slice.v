// ============================================================================
// pkd_phase_slice.v : derotation and hard decision of one symbol
// ============================================================================
`include "pkd_defines.vh"

module pkd_phase_slice (
    input  wire                      clk,
    input  wire [  `PKD_PHASE_W-1:0] neg_phase,
    input  wire [`PKD_SYM_CPX_W-1:0] symbol,
    input  wire [               1:0] format,
    output wire [`PKD_SYM_CPX_W-1:0] derotated,
    output wire [`PKD_SYM_CPX_W-1:0] decision
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam SYM_W = `PKD_SYM_W;
  localparam TRIG_W = 16;
  localparam LEVEL_W = 11;
  localparam INDEX_W = 4;
  localparam MIDS = 15;

  `include "pkd_em_levels.vh"

  // ==========================================================================
  // Derotation
  // ==========================================================================
  wire signed [TRIG_W-1:0] cos_value;
  wire signed [TRIG_W-1:0] sin_value;

  pkd_sincos #(
      .OUT_W(TRIG_W)
  ) u_sincos (
      .clk    (clk),
      .phase  (neg_phase),
      .cos_out(cos_value),
      .sin_out(sin_value)
  );

  reg [`PKD_SYM_CPX_W-1:0] symbol_1_reg;
  reg [`PKD_SYM_CPX_W-1:0] symbol_2_reg;
  reg [1:0] format_1_reg;
  reg [1:0] format_2_reg;
  reg [1:0] format_3_reg;
  reg [1:0] format_4_reg;

  always @(posedge clk) begin
    symbol_1_reg <= symbol;
    symbol_2_reg <= symbol_1_reg;
    format_1_reg <= format;
    format_2_reg <= format_1_reg;
    format_3_reg <= format_2_reg;
    format_4_reg <= format_3_reg;
  end

  wire signed [SYM_W-1:0] rot_i;
  wire signed [SYM_W-1:0] rot_q;

  pkd_cmul #(
      .A_W  (SYM_W),
      .B_W  (TRIG_W),
      .P_W  (SYM_W),
      .SHIFT(TRIG_W - 1)
  ) u_cmul (
      .clk (clk),
      .a_re(symbol_2_reg[SYM_W-1:0]),
      .a_im(symbol_2_reg[2*SYM_W-1:SYM_W]),
      .b_re(cos_value),
      .b_im(sin_value),
      .p_re(rot_i),
      .p_im(rot_q)
  );

  // ==========================================================================
  // Decision compares
  // ==========================================================================
  // 2z is compared with the sum of the two levels, so a tie goes up.
  function [MIDS-1:0] above_mids;
    input [1:0] fmt;
    input signed [SYM_W-1:0] value;
    reg signed [LEVEL_W+1:0] twice;
    reg signed [LEVEL_W-1:0] low_level;
    reg signed [LEVEL_W-1:0] high_level;
    reg signed [LEVEL_W+1:0] level_sum;
    integer j;
    begin
      twice = {value, 1'b0};
      for (j = 0; j < MIDS; j = j + 1) begin
        low_level = level_value(fmt, j[INDEX_W-1:0]);
        high_level = level_value(fmt, j[INDEX_W-1:0] + 4'd1);
        level_sum = {{2{low_level[LEVEL_W-1]}}, low_level} + {{2{high_level[LEVEL_W-1]}}, high_level};
        above_mids[j] = (j < (2 << fmt) - 1) && (twice >= level_sum);
      end
    end
  endfunction

  reg [MIDS-1:0] above_i_reg;
  reg [MIDS-1:0] above_q_reg;
  reg [`PKD_SYM_CPX_W-1:0] rotated_reg;
  reg [1:0] format_5_reg;

  always @(posedge clk) begin
    above_i_reg  <= above_mids(format_4_reg, rot_i);
    above_q_reg  <= above_mids(format_4_reg, rot_q);
    rotated_reg  <= {rot_q, rot_i};
    format_5_reg <= format_4_reg;
  end

  // ==========================================================================
  // Decided levels
  // ==========================================================================
  function [INDEX_W-1:0] count_ones;
    input [MIDS-1:0] bits;
    integer j;
    begin
      count_ones = {INDEX_W{1'b0}};
      for (j = 0; j < MIDS; j = j + 1) begin
        count_ones = count_ones + {{(INDEX_W - 1) {1'b0}}, bits[j]};
      end
    end
  endfunction

  wire signed [LEVEL_W-1:0] level_i = level_value(format_5_reg, count_ones(above_i_reg));
  wire signed [LEVEL_W-1:0] level_q = level_value(format_5_reg, count_ones(above_q_reg));

  reg [`PKD_SYM_CPX_W-1:0] decision_reg;
  reg [`PKD_SYM_CPX_W-1:0] derotated_reg;

  always @(posedge clk) begin
    decision_reg <= {
      {(SYM_W - LEVEL_W) {level_q[LEVEL_W-1]}},
      level_q,
      {(SYM_W - LEVEL_W) {level_i[LEVEL_W-1]}},
      level_i
    };
    derotated_reg <= rotated_reg;
  end

  assign derotated = derotated_reg;
  assign decision  = decision_reg;

endmodule
