// ============================================================================
// pkd_demap_llr.v : max-log LLRs of one Gray PAM dimension
// ============================================================================
`include "pkd_defines.vh"

module pkd_demap_llr (
    input  wire                    clk,
    input  wire [            11:0] magnitude,
    input  wire                    negative,
    input  wire [             1:0] format,
    // Row scale {h, sm}, presented six cycles after its magnitude
    input  wire [            18:0] scale,
    output wire [4*`PKD_LLR_W-1:0] llr
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam BITS_PER_DIM = 4;
  localparam LLR_W = `PKD_LLR_W;
  localparam MAG_W = 12;
  localparam TWICE_W = MAG_W + 1;
  localparam LEVEL_W = 11;
  localparam INDEX_W = 3;
  localparam LEVEL_N = 1 << INDEX_W;
  localparam OFFSET_W = 14;
  localparam DIST_W = LEVEL_W + OFFSET_W;
  localparam CLAMP_W = 16;
  localparam CLAMP_SHIFT = 5;
  localparam SCALED_W = CLAMP_W + 17;
  localparam SCALE_SHIFT = 20;
  localparam H_W = 3;
  localparam H_MAX = 4;
  localparam SHIFTED_W = SCALED_W + H_MAX;
  localparam LLR_MAX = `PKD_LLR_MAX;

  // Table entry: {label, threshold, diff low, sum low, diff high, sum high}
  localparam ENTRY_W = 1 + 5 * LEVEL_W;

  // --------------------------------------------------------------------------
  // Constellation tables
  // --------------------------------------------------------------------------
  // Positive levels, smallest first
  // These functions only build constant tables at elaboration, so
  // their bodies are left out of line and branch coverage.
  /* verilator coverage_off */
  function [LEVEL_W-1:0] level;
    input [1:0] fmt;
    input [INDEX_W-1:0] index;
    begin
      level = {LEVEL_W{1'b0}};
      case ({
        fmt, index
      })
        {`PKD_FMT_QPSK, 3'd0} : level = 11'd362;
        {`PKD_FMT_QAM16, 3'd0} : level = 11'd162;
        {`PKD_FMT_QAM16, 3'd1} : level = 11'd486;
        {`PKD_FMT_QAM64, 3'd0} : level = 11'd79;
        {`PKD_FMT_QAM64, 3'd1} : level = 11'd237;
        {`PKD_FMT_QAM64, 3'd2} : level = 11'd395;
        {`PKD_FMT_QAM64, 3'd3} : level = 11'd553;
        {`PKD_FMT_QAM256, 3'd0} : level = 11'd39;
        {`PKD_FMT_QAM256, 3'd1} : level = 11'd118;
        {`PKD_FMT_QAM256, 3'd2} : level = 11'd196;
        {`PKD_FMT_QAM256, 3'd3} : level = 11'd275;
        {`PKD_FMT_QAM256, 3'd4} : level = 11'd353;
        {`PKD_FMT_QAM256, 3'd5} : level = 11'd432;
        {`PKD_FMT_QAM256, 3'd6} : level = 11'd510;
        {`PKD_FMT_QAM256, 3'd7} : level = 11'd589;
        default: level = {LEVEL_W{1'b0}};
      endcase
    end
  endfunction
  /* verilator coverage_on */

  // Number of positive levels
  function [INDEX_W:0] level_count;
    input [1:0] fmt;
    begin
      level_count = 4'd1 << fmt;
    end
  endfunction

  // Nearest level with bit b (1 to 3) flipped, from below and from above,
  // given as x_n - x_c and x_n + x_c, with the midpoint sum that picks one.
  // These functions only build constant tables at elaboration, so
  // their bodies are left out of line and branch coverage.
  /* verilator coverage_off */
  function [ENTRY_W-1:0] lower_entry;
    input [1:0] fmt;
    input [1:0] bit_index;
    input [INDEX_W-1:0] index;
    begin
      lower_entry = {ENTRY_W{1'b0}};
      case ({
        fmt, bit_index, index
      })
        {2'd1, 2'd1, 3'd0} : lower_entry = {1'b1, 11'd972, -11'sd324, 11'd648, -11'sd324, 11'd648};
        {2'd1, 2'd1, 3'd1} : lower_entry = {1'b0, 11'd324, 11'sd324, 11'd648, 11'sd324, 11'd648};
        {2'd2, 2'd1, 3'd0} : lower_entry = {1'b1, 11'd790, -11'sd316, 11'd474, -11'sd316, 11'd474};
        {2'd2, 2'd1, 3'd1} : lower_entry = {1'b1, 11'd790, -11'sd158, 11'd632, -11'sd158, 11'd632};
        {2'd2, 2'd1, 3'd2} : lower_entry = {1'b0, 11'd474, 11'sd158, 11'd632, 11'sd158, 11'd632};
        {2'd2, 2'd1, 3'd3} : lower_entry = {1'b0, 11'd474, 11'sd316, 11'd790, 11'sd316, 11'd790};
        {2'd2, 2'd2, 3'd0} : lower_entry = {1'b0, 11'd474, -11'sd158, 11'd316, -11'sd158, 11'd316};
        {2'd2, 2'd2, 3'd1} : lower_entry = {1'b1, 11'd632, 11'sd158, 11'd316, -11'sd316, 11'd790};
        {2'd2, 2'd2, 3'd2} : lower_entry = {1'b1, 11'd632, 11'sd316, 11'd474, -11'sd158, 11'd948};
        {2'd2, 2'd2, 3'd3} : lower_entry = {1'b0, 11'd790, 11'sd158, 11'd948, 11'sd158, 11'd948};
        {2'd3, 2'd1, 3'd0} : lower_entry = {1'b1, 11'd706, -11'sd314, 11'd392, -11'sd314, 11'd392};
        {2'd3, 2'd1, 3'd1} : lower_entry = {1'b1, 11'd706, -11'sd235, 11'd471, -11'sd235, 11'd471};
        {2'd3, 2'd1, 3'd2} : lower_entry = {1'b1, 11'd706, -11'sd157, 11'd549, -11'sd157, 11'd549};
        {2'd3, 2'd1, 3'd3} : lower_entry = {1'b1, 11'd706, -11'sd78, 11'd628, -11'sd78, 11'd628};
        {2'd3, 2'd1, 3'd4} : lower_entry = {1'b0, 11'd550, 11'sd78, 11'd628, 11'sd78, 11'd628};
        {2'd3, 2'd1, 3'd5} : lower_entry = {1'b0, 11'd550, 11'sd157, 11'd707, 11'sd157, 11'd707};
        {2'd3, 2'd1, 3'd6} : lower_entry = {1'b0, 11'd550, 11'sd235, 11'd785, 11'sd235, 11'd785};
        {2'd3, 2'd1, 3'd7} : lower_entry = {1'b0, 11'd550, 11'sd314, 11'd864, 11'sd314, 11'd864};
        {2'd3, 2'd2, 3'd0} : lower_entry = {1'b0, 11'd392, -11'sd157, 11'd235, -11'sd157, 11'd235};
        {2'd3, 2'd2, 3'd1} : lower_entry = {1'b0, 11'd392, -11'sd78, 11'd314, -11'sd78, 11'd314};
        {2'd3, 2'd2, 3'd2} : lower_entry = {1'b1, 11'd628, 11'sd78, 11'd314, -11'sd314, 11'd706};
        {2'd3, 2'd2, 3'd3} : lower_entry = {1'b1, 11'd628, 11'sd157, 11'd393, -11'sd235, 11'd785};
        {2'd3, 2'd2, 3'd4} : lower_entry = {1'b1, 11'd628, 11'sd235, 11'd471, -11'sd157, 11'd863};
        {2'd3, 2'd2, 3'd5} : lower_entry = {1'b1, 11'd628, 11'sd314, 11'd550, -11'sd78, 11'd942};
        {2'd3, 2'd2, 3'd6} : lower_entry = {1'b0, 11'd864, 11'sd78, 11'd942, 11'sd78, 11'd942};
        {2'd3, 2'd2, 3'd7} : lower_entry = {1'b0, 11'd864, 11'sd157, 11'd1021, 11'sd157, 11'd1021};
        {2'd3, 2'd3, 3'd0} : lower_entry = {1'b0, 11'd236, -11'sd79, 11'd157, -11'sd79, 11'd157};
        {2'd3, 2'd3, 3'd1} : lower_entry = {1'b1, 11'd314, 11'sd79, 11'd157, -11'sd157, 11'd393};
        {2'd3, 2'd3, 3'd2} : lower_entry = {1'b1, 11'd314, 11'sd157, 11'd235, -11'sd79, 11'd471};
        {2'd3, 2'd3, 3'd3} : lower_entry = {1'b0, 11'd628, 11'sd79, 11'd471, -11'sd157, 11'd707};
        {2'd3, 2'd3, 3'd4} : lower_entry = {1'b0, 11'd628, 11'sd157, 11'd549, -11'sd79, 11'd785};
        {2'd3, 2'd3, 3'd5} : lower_entry = {1'b1, 11'd942, 11'sd79, 11'd785, -11'sd157, 11'd1021};
        {2'd3, 2'd3, 3'd6} : lower_entry = {1'b1, 11'd942, 11'sd157, 11'd863, -11'sd79, 11'd1099};
        {2'd3, 2'd3, 3'd7} : lower_entry = {1'b0, 11'd1020, 11'sd79, 11'd1099, 11'sd79, 11'd1099};
        default: lower_entry = {ENTRY_W{1'b0}};
      endcase
    end
  endfunction

  function [LEVEL_N*LEVEL_W-1:0] level_row;
    input [1:0] fmt;
    integer index;
    begin
      for (index = 0; index < LEVEL_N; index = index + 1) begin
        level_row[index*LEVEL_W+:LEVEL_W] = level(fmt, index[INDEX_W-1:0]);
      end
    end
  endfunction

  // Entry {bit_index, index} in bits ({bit_index, index})·ENTRY_W and up
  function [4*LEVEL_N*ENTRY_W-1:0] lower_row;
    input [1:0] fmt;
    integer bit_index;
    integer index;
    begin
      for (bit_index = 0; bit_index < 4; bit_index = bit_index + 1) begin
        for (index = 0; index < LEVEL_N; index = index + 1) begin
          lower_row[(bit_index*LEVEL_N+index)*ENTRY_W+:ENTRY_W] =
              lower_entry(fmt, bit_index[1:0], index[INDEX_W-1:0]);
        end
      end
    end
  endfunction
  /* verilator coverage_on */

  // Tables per format, format 0 in the low bits
  localparam [4*LEVEL_N*LEVEL_W-1:0] LEVEL_TABLE = {
    level_row(2'd3), level_row(2'd2), level_row(2'd1), level_row(2'd0)
  };
  localparam [16*LEVEL_N*ENTRY_W-1:0] LOWER_TABLE = {
    lower_row(2'd3), lower_row(2'd2), lower_row(2'd1), lower_row(2'd0)
  };

  // --------------------------------------------------------------------------
  // Stage 1: nearest positive level
  // --------------------------------------------------------------------------
  // Each threshold passed moves the nearest level up by one.
  wire [        TWICE_W-1:0] twice = {magnitude, 1'b0};
  wire [                6:0] above_midpoint;
  wire [LEVEL_N*LEVEL_W-1:0] levels = LEVEL_TABLE[format*LEVEL_N*LEVEL_W+:LEVEL_N*LEVEL_W];

  genvar midpoint;

  generate
    for (midpoint = 0; midpoint < 7; midpoint = midpoint + 1) begin : g_midpoint
      localparam [INDEX_W-1:0] LOWER = midpoint;
      localparam [INDEX_W-1:0] UPPER = midpoint + 1;

      wire [LEVEL_W-1:0] lower_level = levels[LOWER*LEVEL_W+:LEVEL_W];
      wire [LEVEL_W-1:0] upper_level = levels[UPPER*LEVEL_W+:LEVEL_W];
      wire [  INDEX_W:0] count = level_count(format);
      wire [TWICE_W-1:0] midpoint_sum = {2'b00, lower_level} + {2'b00, upper_level};

      assign above_midpoint[midpoint] = ({1'b0, UPPER} < count) && (twice >= midpoint_sum);
    end
  endgenerate

  reg [INDEX_W-1:0] nearest;

  integer count_index;

  always @* begin
    nearest = {INDEX_W{1'b0}};
    for (count_index = 0; count_index < 7; count_index = count_index + 1) begin
      nearest = nearest + {{(INDEX_W - 1) {1'b0}}, above_midpoint[count_index]};
    end
  end

  reg [MAG_W-1:0] magnitude_1_reg;
  reg negative_1_reg;
  reg [1:0] format_1_reg;
  reg [INDEX_W-1:0] nearest_1_reg;

  always @(posedge clk) begin
    magnitude_1_reg <= magnitude;
    negative_1_reg  <= negative;
    format_1_reg    <= format;
    nearest_1_reg   <= nearest;
  end

  // --------------------------------------------------------------------------
  // Stage 2: table
  // --------------------------------------------------------------------------
  reg [ENTRY_W*BITS_PER_DIM-1:0] entry_2_reg;
  reg [MAG_W-1:0] magnitude_2_reg;
  reg [1:0] format_2_reg;

  wire [LEVEL_N*LEVEL_W-1:0] levels_1 = LEVEL_TABLE[format_1_reg*LEVEL_N*LEVEL_W+:LEVEL_N*LEVEL_W];
  wire [LEVEL_W-1:0] nearest_level = levels_1[nearest_1_reg*LEVEL_W+:LEVEL_W];
  wire [LEVEL_W-1:0] smallest_level = levels_1[LEVEL_W-1:0];

  // The first bit is the sign, and its flipped neighbour is the negative of
  // the smallest level.
  wire [LEVEL_W-1:0] sign_diff = nearest_level + smallest_level;
  wire [LEVEL_W-1:0] sign_sum = nearest_level - smallest_level;
  wire [ENTRY_W-1:0] sign_entry = {
    ~negative_1_reg, {LEVEL_W{1'b0}}, sign_diff, sign_sum, sign_diff, sign_sum
  };

  always @(posedge clk) begin
    entry_2_reg <= {
      LOWER_TABLE[{format_1_reg, 2'd3, nearest_1_reg}*ENTRY_W+:ENTRY_W],
      LOWER_TABLE[{format_1_reg, 2'd2, nearest_1_reg}*ENTRY_W+:ENTRY_W],
      LOWER_TABLE[{format_1_reg, 2'd1, nearest_1_reg}*ENTRY_W+:ENTRY_W],
      sign_entry
    };
    magnitude_2_reg <= magnitude_1_reg;
    format_2_reg <= format_1_reg;
  end

  // --------------------------------------------------------------------------
  // Stages 3 to 8, per bit
  // --------------------------------------------------------------------------
  wire [TWICE_W-1:0] twice_2 = {magnitude_2_reg, 1'b0};

  // Format pipeline, index n holds stage n + 3
  reg [1:0] format_pipe_reg[0:4];
  reg [TWICE_W-1:0] twice_3_reg;

  integer stage;

  always @(posedge clk) begin
    format_pipe_reg[0] <= format_2_reg;
    for (stage = 1; stage < 5; stage = stage + 1) begin
      format_pipe_reg[stage] <= format_pipe_reg[stage-1];
    end
    twice_3_reg <= twice_2;
  end

  genvar bit_number;

  generate
    for (bit_number = 0; bit_number < BITS_PER_DIM; bit_number = bit_number + 1) begin : g_bit
      wire [ENTRY_W-1:0] entry = entry_2_reg[bit_number*ENTRY_W+:ENTRY_W];

      // Entry fields
      wire label = entry[ENTRY_W-1];
      wire [LEVEL_W-1:0] threshold = entry[5*LEVEL_W-1:4*LEVEL_W];
      wire [LEVEL_W-1:0] diff_low = entry[4*LEVEL_W-1:3*LEVEL_W];
      wire [LEVEL_W-1:0] sum_low = entry[3*LEVEL_W-1:2*LEVEL_W];
      wire [LEVEL_W-1:0] diff_high = entry[2*LEVEL_W-1:LEVEL_W];
      wire [LEVEL_W-1:0] sum_high = entry[LEVEL_W-1:0];

      // Stage 3: nearer flipped neighbour
      reg signed [LEVEL_W-1:0] diff_3_reg;
      reg [LEVEL_W-1:0] sum_3_reg;
      reg label_3_reg;

      always @(posedge clk) begin
        if (twice_2 >= {2'b00, threshold}) begin
          diff_3_reg <= diff_high;
          sum_3_reg  <= sum_high;
        end else begin
          diff_3_reg <= diff_low;
          sum_3_reg  <= sum_low;
        end
        label_3_reg <= label;
      end

      // Stage 4: offset from the midpoint
      reg signed [LEVEL_W-1:0] diff_4_reg;
      reg signed [OFFSET_W-1:0] offset_4_reg;
      reg label_4_reg;

      always @(posedge clk) begin
        diff_4_reg   <= diff_3_reg;
        offset_4_reg <= $signed({1'b0, twice_3_reg}) - $signed({3'b000, sum_3_reg});
        label_4_reg  <= label_3_reg;
      end

      // Stage 5: distance difference, never negative
      reg signed [DIST_W-1:0] distance_5_reg;
      reg label_5_reg;

      always @(posedge clk) begin
        distance_5_reg <= diff_4_reg * offset_4_reg;
        label_5_reg    <= label_4_reg;
      end

      // Stage 6: sign by label, then clamp D / 32 to 16 bits
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [DIST_W-1:0] signed_distance = label_5_reg ? -distance_5_reg : distance_5_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [DIST_W-CLAMP_SHIFT-1:0] coarse = signed_distance[DIST_W-1:CLAMP_SHIFT];
      wire coarse_fits = (&coarse[DIST_W-CLAMP_SHIFT-1:CLAMP_W-1]) |
          ~(|coarse[DIST_W-CLAMP_SHIFT-1:CLAMP_W-1]);
      reg signed [CLAMP_W-1:0] clamped_6_reg;

      always @(posedge clk) begin
        if (coarse_fits) begin
          clamped_6_reg <= coarse[CLAMP_W-1:0];
        end else if (coarse[DIST_W-CLAMP_SHIFT-1]) begin
          clamped_6_reg <= {1'b1, {(CLAMP_W - 1) {1'b0}}};
        end else begin
          clamped_6_reg <= {1'b0, {(CLAMP_W - 1) {1'b1}}};
        end
      end

      // Stage 7: scaling with the rounding add
      // The low bits are rounded away in the last stage.
      /* verilator lint_off UNUSEDSIGNAL */
      reg signed [SCALED_W-1:0] scaled_7_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [H_W-1:0] shift_7_reg;

      // The mantissa sm stands for s >> h, so the product is rounded at
      // bit 19 - h and shifted by 20 - h.
      wire [H_W-1:0] scale_shift = scale[18:16];
      wire signed [SCALED_W-1:0] round_half = $signed(
          {{(SCALED_W - SCALE_SHIFT) {1'b0}}, 1'b1, {(SCALE_SHIFT - 1) {1'b0}}}
      ) >>> scale_shift;

      always @(posedge clk) begin
        scaled_7_reg <= clamped_6_reg * $signed({1'b0, scale[15:0]}) + round_half;
        shift_7_reg  <= scale_shift;
      end

      // Stage 8: clamp to the LLR range, zero past the format's bits
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [SHIFTED_W-1:0] scaled_shifted = {{H_MAX{scaled_7_reg[SCALED_W-1]}}, scaled_7_reg} <<<
          shift_7_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [SHIFTED_W-SCALE_SHIFT-1:0] rounded = scaled_shifted[SHIFTED_W-1:SCALE_SHIFT];
      // A format has format + 1 bits per dimension.
      wire in_format;
      if (bit_number == 0) begin : g_always
        assign in_format = 1'b1;
      end else begin : g_by_format
        assign in_format = (bit_number <= format_pipe_reg[4]);
      end
      reg [LLR_W-1:0] llr_8_reg;

      always @(posedge clk) begin
        if (!in_format) begin
          llr_8_reg <= {LLR_W{1'b0}};
        end else if (rounded > LLR_MAX) begin
          llr_8_reg <= LLR_MAX;
        end else if (rounded < -LLR_MAX) begin
          llr_8_reg <= -LLR_MAX;
        end else begin
          llr_8_reg <= rounded[LLR_W-1:0];
        end
      end

      assign llr[bit_number*LLR_W+:LLR_W] = llr_8_reg;
    end
  endgenerate

endmodule
