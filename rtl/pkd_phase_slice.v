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
  localparam LEVEL_N = 1 << INDEX_W;
  localparam MIDS = 15;
  localparam SUM_W = LEVEL_W + 2;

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
  // Sums of adjacent levels of one format
  // These functions only build constant tables at elaboration, so
  // their bodies are left out of line and branch coverage.
  /* verilator coverage_off */
  function [MIDS*SUM_W-1:0] level_sum_row;
    input [1:0] fmt;
    reg signed [LEVEL_W-1:0] low_level;
    reg signed [LEVEL_W-1:0] high_level;
    integer j;
    begin
      for (j = 0; j < MIDS; j = j + 1) begin
        low_level = level_value(fmt, j[INDEX_W-1:0]);
        high_level = level_value(fmt, j[INDEX_W-1:0] + 4'd1);
        level_sum_row[j*SUM_W+:SUM_W] = {{2{low_level[LEVEL_W-1]}}, low_level}
                                      + {{2{high_level[LEVEL_W-1]}}, high_level};
      end
    end
  endfunction

  function [MIDS-1:0] mid_used_row;
    input [1:0] fmt;
    integer j;
    begin
      for (j = 0; j < MIDS; j = j + 1) begin
        mid_used_row[j] = (j < (2 << fmt) - 1);
      end
    end
  endfunction
  /* verilator coverage_on */

  // Tables per format, format 0 in the low bits
  localparam [4*LEVEL_N*LEVEL_W-1:0] LEVEL_TABLE = {
    level_row(2'd3), level_row(2'd2), level_row(2'd1), level_row(2'd0)
  };
  localparam [4*MIDS*SUM_W-1:0] LEVEL_SUM_TABLE = {
    level_sum_row(2'd3), level_sum_row(2'd2), level_sum_row(2'd1), level_sum_row(2'd0)
  };
  localparam [4*MIDS-1:0] MID_USED_TABLE = {
    mid_used_row(2'd3), mid_used_row(2'd2), mid_used_row(2'd1), mid_used_row(2'd0)
  };

  // 2z is compared with the sum of the two levels, so a tie goes up.
  wire [MIDS*SUM_W-1:0] level_sums = LEVEL_SUM_TABLE[format_4_reg*MIDS*SUM_W+:MIDS*SUM_W];
  wire [MIDS-1:0] mids_used = MID_USED_TABLE[format_4_reg*MIDS+:MIDS];
  wire signed [SUM_W-1:0] twice_i = {rot_i, 1'b0};
  wire signed [SUM_W-1:0] twice_q = {rot_q, 1'b0};
  wire [MIDS-1:0] above_i;
  wire [MIDS-1:0] above_q;

  genvar mid;
  generate
    for (mid = 0; mid < MIDS; mid = mid + 1) begin : g_mid
      wire signed [SUM_W-1:0] level_sum = level_sums[mid*SUM_W+:SUM_W];
      assign above_i[mid] = mids_used[mid] && (twice_i >= level_sum);
      assign above_q[mid] = mids_used[mid] && (twice_q >= level_sum);
    end
  endgenerate

  reg [MIDS-1:0] above_i_reg;
  reg [MIDS-1:0] above_q_reg;
  reg [`PKD_SYM_CPX_W-1:0] rotated_reg;
  reg [1:0] format_5_reg;

  always @(posedge clk) begin
    above_i_reg  <= above_i;
    above_q_reg  <= above_q;
    rotated_reg  <= {rot_q, rot_i};
    format_5_reg <= format_4_reg;
  end

  // ==========================================================================
  // Decided levels
  // ==========================================================================
  reg [INDEX_W-1:0] count_i;
  reg [INDEX_W-1:0] count_q;
  integer bit_index;

  always @* begin
    count_i = {INDEX_W{1'b0}};
    count_q = {INDEX_W{1'b0}};
    for (bit_index = 0; bit_index < MIDS; bit_index = bit_index + 1) begin
      count_i = count_i + {{(INDEX_W - 1) {1'b0}}, above_i_reg[bit_index]};
      count_q = count_q + {{(INDEX_W - 1) {1'b0}}, above_q_reg[bit_index]};
    end
  end

  wire [LEVEL_N*LEVEL_W-1:0] levels = LEVEL_TABLE[format_5_reg*LEVEL_N*LEVEL_W+:LEVEL_N*LEVEL_W];
  wire signed [LEVEL_W-1:0] level_i = levels[count_i*LEVEL_W+:LEVEL_W];
  wire signed [LEVEL_W-1:0] level_q = levels[count_q*LEVEL_W+:LEVEL_W];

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
