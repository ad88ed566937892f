// ============================================================================
// pkd_eq_blind.v : CMA and RDE terms with their regressors
// ============================================================================
`include "pkd_defines.vh"

module pkd_eq_blind #(
    parameter LANES = 16
) (
    input  wire                                      clk,
    input  wire                                      aresetn,
    input  wire                                      s_valid,
    input  wire [                `PKD_MAX_LANES-1:0] s_lane_valid,
    input  wire [                   `PKD_LANE_W-1:0] s_head_lane,
    input  wire [                      80*LANES-1:0] s_data,
    input  wire [`PKD_POLS*LANES*`PKD_SYM_CPX_W-1:0] y_data,
    input  wire [                 `PKD_EQ_MODE_W-1:0] mode,
    input  wire                                      sing_enable,
    input  wire [                               1:0] format,
    output wire                                      term_valid,
    output wire [                 `PKD_EQ_MODE_W-1:0] term_mode,
    output wire [                              15:0] term_cost,
    output wire                                      term_valid_next,
    output wire [                 `PKD_EQ_MODE_W-1:0] term_mode_next,
    output wire [           `PKD_EQ_ERROR_BUS_W-1:0] term_error_next,
    output wire [                `PKD_EQ_REG_W-1:0] term_regressor_next,
    output wire [                `PKD_MAX_LANES-1:0] out_lane_valid,
    output wire [                   `PKD_LANE_W-1:0] out_head_lane,
    output wire [                   `PKD_LANE_W-1:0] out_lane,
    output wire                                      out_stat,
    output wire [                 `PKD_EQ_MODE_W-1:0] out_mode,
    output wire                                      q_valid,
    output wire [                `PKD_MAX_LANES-1:0] q_lane_valid,
    output wire [                   `PKD_LANE_W-1:0] q_head_lane,
    output wire [    LANES*4*2*`PKD_EQ_REG_PART_W-1:0] q_data
);

  // --------------------------------------------------------------------------
  // Widths and constants
  // --------------------------------------------------------------------------
  localparam SMP_W = `PKD_SMP_W;
  localparam SMP_CPX_W = `PKD_SMP_CPX_W;
  localparam SYM_W = `PKD_SYM_W;
  localparam SYM_CPX_W = `PKD_SYM_CPX_W;
  localparam LANE_MASK_W = `PKD_MAX_LANES;
  localparam LANE_W = `PKD_LANE_W;
  localparam LANE_BITS = $clog2(LANES);
  localparam MODE_W = `PKD_EQ_MODE_W;
  localparam TAPS = `PKD_MAX_TAPS;
  localparam REG_PART_W = `PKD_EQ_REG_PART_W;
  localparam REG_CPX_W = 2 * REG_PART_W;
  localparam REG_W = `PKD_EQ_REG_W;
  localparam ERROR_W = `PKD_EQ_ERROR_W;

  // Quantized symbol of both inputs: {Y h1, Y h0, X h1, X h0}
  localparam QSYM_W = 4 * REG_CPX_W;
  localparam SPAN = (TAPS + 1) / 2;

  // Cycles from the regressor register to the input of the term register,
  // and from the lane register to the equalizer output
  localparam REG_DELAY = 10;
  localparam LANE_DELAY = 5;

  localparam SQUARE_W = 2 * SYM_W - 1;
  localparam POWER_W = SQUARE_W + 1;
  localparam RADIUS_W = 20;
  localparam DIFF_W = POWER_W + 2;
  localparam D_W = 15;
  localparam PRODUCT_W = SYM_W + D_W;
  localparam ROUND_SHIFT = 10;
  localparam RINGS = 36;
  localparam THRESHOLDS = RINGS - 1;
  localparam signed [DIFF_W-1:0] ROUND_DIFF = 512;
  localparam signed [PRODUCT_W-1:0] ROUND_PRODUCT = 512;

  localparam [MODE_W-1:0] MODE_CMA = `PKD_EQ_MODE_CMA;
  localparam [MODE_W-1:0] MODE_RDE = `PKD_EQ_MODE_RDE;

  // --------------------------------------------------------------------------
  // Constellation radii
  // --------------------------------------------------------------------------
  // Squared ring radii a^2 + b^2 of the rounded levels, in increasing order
  function [RADIUS_W-1:0] ring_square;
    input [1:0] fmt;
    input integer index;
    begin
      ring_square = {RADIUS_W{1'b0}};
      case (fmt)
        `PKD_FMT_QPSK: ring_square = 20'd262088;
        `PKD_FMT_QAM16:
        case (index)
          0: ring_square = 20'd52488;
          1: ring_square = 20'd262440;
          default: ring_square = 20'd472392;
        endcase
        `PKD_FMT_QAM64:
        case (index)
          0: ring_square = 20'd12482;
          1: ring_square = 20'd62410;
          2: ring_square = 20'd112338;
          3: ring_square = 20'd162266;
          4: ring_square = 20'd212194;
          5: ring_square = 20'd312050;
          6: ring_square = 20'd361978;
          7: ring_square = 20'd461834;
          default: ring_square = 20'd611618;
        endcase
        default:
        case (index)
          0: ring_square = 20'd3042;
          1: ring_square = 20'd15445;
          2: ring_square = 20'd27848;
          3: ring_square = 20'd39937;
          4: ring_square = 20'd52340;
          5: ring_square = 20'd76832;
          6: ring_square = 20'd77146;
          7: ring_square = 20'd89549;
          8: ring_square = 20'd114041;
          9: ring_square = 20'd126130;
          10: ring_square = 20'd138533;
          11: ring_square = 20'd151250;
          12: ring_square = 20'd163025;
          13: ring_square = 20'd188145;
          14: ring_square = 20'd200234;
          15: ring_square = 20'd200548;
          16: ring_square = 20'd225040;
          17: ring_square = 20'd249218;
          18: ring_square = 20'd261621;
          19: ring_square = 20'd262249;
          20: ring_square = 20'd274024;
          21: ring_square = 20'd298516;
          22: ring_square = 20'd311233;
          23: ring_square = 20'd335725;
          24: ring_square = 20'd348442;
          25: ring_square = 20'd360845;
          26: ring_square = 20'd373248;
          27: ring_square = 20'd384709;
          28: ring_square = 20'd385337;
          29: ring_square = 20'd422546;
          30: ring_square = 20'd446724;
          31: ring_square = 20'd471530;
          32: ring_square = 20'd520200;
          33: ring_square = 20'd533545;
          34: ring_square = 20'd607021;
          default: ring_square = 20'd693842;
        endcase
      endcase
    end
  endfunction

  function integer ring_count;
    input [1:0] fmt;
    begin
      case (fmt)
        `PKD_FMT_QPSK: ring_count = 1;
        `PKD_FMT_QAM16: ring_count = 3;
        `PKD_FMT_QAM64: ring_count = 9;
        default: ring_count = 36;
      endcase
    end
  endfunction

  // Boundary between ring index and index + 1; p at or above it takes the
  // larger ring. Past the last ring it lies above every reachable p.
  function [POWER_W:0] ring_threshold;
    input [1:0] fmt;
    input integer index;
    begin
      if (index + 1 < ring_count(fmt)) begin
        ring_threshold = ({{(POWER_W - RADIUS_W + 1) {1'b0}}, ring_square(fmt, index)} +
            {{(POWER_W - RADIUS_W + 1) {1'b0}}, ring_square(fmt, index + 1)} + 1'b1) >> 1;
      end else begin
        ring_threshold = {1'b1, {POWER_W{1'b0}}};
      end
    end
  endfunction

  function [RADIUS_W-1:0] cma_square;
    input [1:0] fmt;
    begin
      case (fmt)
        `PKD_FMT_QPSK: cma_square = 20'd262088;
        `PKD_FMT_QAM16: cma_square = 20'd346421;
        `PKD_FMT_QAM64: cma_square = 20'd361978;
        default: cma_square = 20'd365523;
      endcase
    end
  endfunction

  // 6-bit regressor part, floor((u + 8) / 16) clamped to -32..31
  function [REG_PART_W-1:0] quantize;
    input [SMP_W-1:0] value;
    // The low four bits are dropped by the quantization.
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [SMP_W:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      rounded = $signed({value[SMP_W-1], value}) + 11'sd8;
      if (rounded[SMP_W:SMP_W-2] == 3'b010 || rounded[SMP_W:SMP_W-2] == 3'b011) begin
        quantize = 6'd31;
      end else begin
        quantize = rounded[SMP_W-1:4];
      end
    end
  endfunction

  genvar lane;
  genvar pol;
  genvar half;
  genvar back;
  genvar stage;
  genvar out_pol;

  // --------------------------------------------------------------------------
  // Stage 1: gradient lane and quantized beat
  // --------------------------------------------------------------------------
  reg [LANE_BITS-1:0] beat_count_reg;
  reg                 a1_valid_reg;
  reg [LANE_MASK_W-1:0] a1_lane_valid_reg;
  reg [LANE_W-1:0] a1_head_reg;
  reg [LANE_W-1:0] a1_lane_reg;
  reg [LANES*QSYM_W-1:0] a1_data_reg;
  wire [LANES*QSYM_W-1:0] quantized;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_quantize
      for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
        for (half = 0; half < 2; half = half + 1) begin : g_half
          localparam SOURCE = ((pol * LANES + lane) * 2 + half) * SMP_CPX_W;
          localparam TARGET = lane * QSYM_W + (pol * 2 + half) * REG_CPX_W;
          assign quantized[TARGET+:REG_CPX_W] = {
            quantize(s_data[SOURCE+SMP_W+:SMP_W]), quantize(s_data[SOURCE+:SMP_W])
          };
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!aresetn) begin
      beat_count_reg    <= {LANE_BITS{1'b0}};
      a1_valid_reg      <= 1'b0;
      a1_lane_valid_reg <= {LANE_MASK_W{1'b0}};
      a1_head_reg       <= {LANE_W{1'b0}};
      a1_lane_reg       <= {LANE_W{1'b0}};
    end else begin
      a1_valid_reg      <= s_valid;
      a1_lane_valid_reg <= s_lane_valid;
      a1_head_reg       <= s_head_lane;
      a1_lane_reg       <= {{(LANE_W - LANE_BITS) {1'b0}}, beat_count_reg};
      if (s_valid) begin
        beat_count_reg <= beat_count_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    a1_data_reg <= quantized;
  end

  // --------------------------------------------------------------------------
  // Stage 2: regressor
  // --------------------------------------------------------------------------
  wire [SPAN*QSYM_W-1:0] window;

  pkd_eq_window #(
      .LANES   (LANES),
      .SYMBOL_W(QSYM_W),
      .SPAN    (SPAN)
  ) u_window (
      .clk          (clk),
      .aresetn      (aresetn),
      .in_valid     (a1_valid_reg),
      .in_lane_valid(a1_lane_valid_reg),
      .in_head_lane (a1_head_reg),
      .in_data      (a1_data_reg),
      .select_lane  (a1_lane_reg),
      .window       (window)
  );

  // Tap 2m meets the later half of symbol s - m and tap 2m + 1 the earlier.
  wire [REG_W-1:0] regressor;

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_reg_pol
      for (back = 0; back < TAPS; back = back + 1) begin : g_reg_tap
        localparam SYMBOL = back / 2;
        localparam HALF = 1 - (back % 2);
        assign regressor[(pol*TAPS+back)*REG_CPX_W+:REG_CPX_W] =
            window[SYMBOL*QSYM_W+(pol*2+HALF)*REG_CPX_W+:REG_CPX_W];
      end
    end
  endgenerate

  // The window past tap 14 is not part of the regressor.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REG_CPX_W-1:0] unused_half_x = window[(SPAN-1)*QSYM_W+:REG_CPX_W];
  wire [REG_CPX_W-1:0] unused_half_y = window[(SPAN-1)*QSYM_W+2*REG_CPX_W+:REG_CPX_W];
  /* verilator lint_on UNUSEDSIGNAL */

  wire blind_mode = (mode == MODE_CMA) || (mode == MODE_RDE);
  wire lane_used = a1_valid_reg && a1_lane_valid_reg[a1_lane_reg];

  // Control of one term: {stat, term, mode, lane, head, lane mask, valid}
  localparam CTRL_W = 2 + MODE_W + 2 * LANE_W + LANE_MASK_W + 1;

  reg [CTRL_W-1:0] ctrl_pipe_reg[0:LANE_DELAY];
  reg [REG_W-1:0] regressor_pipe_reg[0:REG_DELAY];

  always @(posedge clk) begin
    if (!aresetn) begin
      ctrl_pipe_reg[0] <= {CTRL_W{1'b0}};
    end else begin
      ctrl_pipe_reg[0] <= {
        lane_used && blind_mode && sing_enable,
        lane_used && blind_mode,
        mode,
        a1_lane_reg,
        a1_head_reg,
        a1_lane_valid_reg,
        a1_valid_reg
      };
    end
  end

  always @(posedge clk) begin
    regressor_pipe_reg[0] <= regressor;
  end

  // --------------------------------------------------------------------------
  // Regressor and control delay
  // --------------------------------------------------------------------------
  generate
    for (stage = 1; stage <= LANE_DELAY; stage = stage + 1) begin : g_ctrl_delay
      always @(posedge clk) begin
        if (!aresetn) begin
          ctrl_pipe_reg[stage] <= {CTRL_W{1'b0}};
        end else begin
          ctrl_pipe_reg[stage] <= ctrl_pipe_reg[stage-1];
        end
      end
    end

    for (stage = 1; stage <= REG_DELAY; stage = stage + 1) begin : g_reg_delay
      always @(posedge clk) begin
        regressor_pipe_reg[stage] <= regressor_pipe_reg[stage-1];
      end
    end
  endgenerate

  // Fields of the control word as the equalizer output arrives
  wire [CTRL_W-1:0] at_output = ctrl_pipe_reg[LANE_DELAY];
  wire at_output_stat = at_output[CTRL_W-1];
  wire at_output_term = at_output[CTRL_W-2];
  wire [MODE_W-1:0] at_output_mode = at_output[CTRL_W-3-:MODE_W];
  wire [LANE_W-1:0] at_output_lane = at_output[2*LANE_W+LANE_MASK_W:LANE_W+LANE_MASK_W+1];
  wire [LANE_W-1:0] at_output_head = at_output[LANE_W+LANE_MASK_W:LANE_MASK_W+1];
  wire [LANE_MASK_W-1:0] at_output_mask = at_output[LANE_MASK_W:1];
  // Bit 0 is the beat valid, which the equalizer output carries itself.
  /* verilator lint_off UNUSEDSIGNAL */
  wire at_output_valid = at_output[0];
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Error: output symbol, squares, power
  // --------------------------------------------------------------------------
  // Stage valid and mode, from the output stage on
  reg [5:0] term_pipe_reg;
  reg [MODE_W-1:0] mode_pipe_reg[0:5];
  reg [1:0] format_pipe_reg[0:3];

  always @(posedge clk) begin
    if (!aresetn) begin
      term_pipe_reg <= 6'd0;
    end else begin
      term_pipe_reg <= {term_pipe_reg[4:0], at_output_term};
    end
  end

  integer pipe_index;

  always @(posedge clk) begin
    mode_pipe_reg[0]   <= at_output_mode;
    format_pipe_reg[0] <= format;
    for (pipe_index = 1; pipe_index < 6; pipe_index = pipe_index + 1) begin
      mode_pipe_reg[pipe_index] <= mode_pipe_reg[pipe_index-1];
    end
    for (pipe_index = 1; pipe_index < 4; pipe_index = pipe_index + 1) begin
      format_pipe_reg[pipe_index] <= format_pipe_reg[pipe_index-1];
    end
  end

  localparam DSQ_W = 2 * D_W - 1;
  localparam COST_SHIFT = 10;
  localparam COST_W = 16;

  wire [2*DSQ_W-1:0] d_squares;

  generate
    for (out_pol = 0; out_pol < 2; out_pol = out_pol + 1) begin : g_error
      wire [LANES*SYM_CPX_W-1:0] pol_data = y_data[out_pol*LANES*SYM_CPX_W+:LANES*SYM_CPX_W];
      wire [SYM_CPX_W-1:0] picked = pol_data[at_output_lane[LANE_BITS-1:0]*SYM_CPX_W+:SYM_CPX_W];

      reg signed [SYM_W-1:0] e1_i_reg;
      reg signed [SYM_W-1:0] e1_q_reg;
      reg signed [SYM_W-1:0] e2_i_reg;
      reg signed [SYM_W-1:0] e2_q_reg;
      reg signed [SYM_W-1:0] e3_i_reg;
      reg signed [SYM_W-1:0] e3_q_reg;
      reg signed [SYM_W-1:0] e4_i_reg;
      reg signed [SYM_W-1:0] e4_q_reg;
      reg signed [SYM_W-1:0] e5_i_reg;
      reg signed [SYM_W-1:0] e5_q_reg;
      reg [SQUARE_W-1:0] square_i_reg;
      reg [SQUARE_W-1:0] square_q_reg;
      reg [POWER_W-1:0] power_reg;
      reg [POWER_W-1:0] power_copy_reg;
      reg [THRESHOLDS-1:0] above_reg;
      reg signed [D_W-1:0] d_reg;
      reg [DSQ_W-1:0] d_square_reg;

      // Output symbol of the gradient lane
      always @(posedge clk) begin
        e1_i_reg <= picked[SYM_W-1:0];
        e1_q_reg <= picked[SYM_CPX_W-1:SYM_W];
      end

      // Squares, whose sign bit is always clear
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [2*SYM_W-1:0] square_i = e1_i_reg * e1_i_reg;
      wire signed [2*SYM_W-1:0] square_q = e1_q_reg * e1_q_reg;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        square_i_reg <= square_i[SQUARE_W-1:0];
        square_q_reg <= square_q[SQUARE_W-1:0];
        e2_i_reg     <= e1_i_reg;
        e2_q_reg     <= e1_q_reg;
      end

      // Power
      always @(posedge clk) begin
        power_reg <= {1'b0, square_i_reg} + {1'b0, square_q_reg};
        e3_i_reg  <= e2_i_reg;
        e3_q_reg  <= e2_q_reg;
      end

      // Ring compares
      integer ring;

      always @(posedge clk) begin
        for (ring = 0; ring < THRESHOLDS; ring = ring + 1) begin
          above_reg[ring] <= ({1'b0, power_reg} >= ring_threshold(format_pipe_reg[2], ring));
        end
        power_copy_reg <= power_reg;
        e4_i_reg       <= e3_i_reg;
        e4_q_reg       <= e3_q_reg;
      end

      // Radius and d
      reg [RADIUS_W-1:0] radius;
      integer pick;

      always @* begin
        if (mode_pipe_reg[3] == MODE_RDE) begin
          radius = {RADIUS_W{1'b0}};
          for (pick = 0; pick < RINGS; pick = pick + 1) begin
            if ((pick == 0 || above_reg[(pick>0)?pick-1:0]) &&
                (pick == RINGS - 1 || !above_reg[(pick<THRESHOLDS)?pick:0])) begin
              radius = radius | ring_square(format_pipe_reg[3], pick);
            end
          end
        end else begin
          radius = cma_square(format_pipe_reg[3]);
        end
      end

      // The rounding drops the low bits, and the top bits only extend the sign.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [DIFF_W-1:0] difference = $signed({2'b00, power_copy_reg}) -
          $signed({{(DIFF_W - RADIUS_W) {1'b0}}, radius}) + ROUND_DIFF;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        d_reg    <= difference[ROUND_SHIFT+D_W-1:ROUND_SHIFT];
        e5_i_reg <= e4_i_reg;
        e5_q_reg <= e4_q_reg;
      end

      // Error, registered with the term choice in pkd_eq_adapt
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [PRODUCT_W-1:0] product_i = e5_i_reg * d_reg + ROUND_PRODUCT;
      wire signed [PRODUCT_W-1:0] product_q = e5_q_reg * d_reg + ROUND_PRODUCT;
      /* verilator lint_on UNUSEDSIGNAL */

      // Square of d for the convergence measure; the sign bit is always clear.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [2*D_W-1:0] d_square = d_reg * d_reg;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        d_square_reg <= d_square[DSQ_W-1:0];
      end

      assign term_error_next[out_pol*2*ERROR_W+:2*ERROR_W] = {
        product_q[ROUND_SHIFT+ERROR_W-1:ROUND_SHIFT], product_i[ROUND_SHIFT+ERROR_W-1:ROUND_SHIFT]
      };
      assign d_squares[out_pol*DSQ_W+:DSQ_W] = d_square_reg;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // CMA cost of both outputs
  // --------------------------------------------------------------------------
  // The low bits are dropped by the scaling.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DSQ_W:0] cost_sum = {1'b0, d_squares[DSQ_W-1:0]} + {1'b0, d_squares[2*DSQ_W-1:DSQ_W]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DSQ_W-COST_SHIFT:0] cost_scaled = cost_sum[DSQ_W:COST_SHIFT];
  wire cost_high = |cost_scaled[DSQ_W-COST_SHIFT:COST_W];

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign term_cost           = cost_high ? {COST_W{1'b1}} : cost_scaled[COST_W-1:0];
  assign term_valid          = term_pipe_reg[5];
  assign term_mode           = mode_pipe_reg[5];
  assign term_valid_next     = term_pipe_reg[4];
  assign term_mode_next      = mode_pipe_reg[4];
  assign term_regressor_next = regressor_pipe_reg[REG_DELAY];

  assign out_lane_valid = at_output_mask;
  assign out_head_lane  = at_output_head;
  assign out_lane       = at_output_lane;
  assign out_stat       = at_output_stat;
  assign out_mode       = at_output_mode;

  assign q_valid        = a1_valid_reg;
  assign q_lane_valid   = a1_lane_valid_reg;
  assign q_head_lane    = a1_head_reg;
  assign q_data         = a1_data_reg;

endmodule
