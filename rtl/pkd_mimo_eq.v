// ============================================================================
// pkd_mimo_eq.v : 2x2 butterfly FIR on T/2 samples
// ============================================================================
`include "pkd_defines.vh"

module pkd_mimo_eq #(
    parameter LANES = 16
) (
    input  wire                                      clk,
    input  wire                                      aresetn,
    input  wire                                      s_valid,
    input  wire [                              15:0] s_lane_valid,
    input  wire [                               3:0] s_head_lane,
    input  wire [                      80*LANES-1:0] s_data,
    input  wire [4*`PKD_MAX_TAPS*`PKD_TAP_CPX_W-1:0] taps,
    input  wire                                      taps_load,
    output wire                                      m_valid,
    output wire [                              15:0] m_lane_valid,
    output wire [                               3:0] m_head_lane,
    output wire [                      48*LANES-1:0] m_data
);

  // --------------------------------------------------------------------------
  // Widths and sizes
  // --------------------------------------------------------------------------
  localparam TAPS = `PKD_MAX_TAPS;
  localparam TAP_W = `PKD_TAP_W;
  localparam TAP_CPX_W = `PKD_TAP_CPX_W;
  localparam TAPS_BUS_W = 4 * TAPS * TAP_CPX_W;
  localparam SMP_W = `PKD_SMP_W;
  localparam SMP_CPX_W = `PKD_SMP_CPX_W;
  localparam SYM_W = `PKD_SYM_W;
  localparam SYM_CPX_W = `PKD_SYM_CPX_W;
  localparam LANE_MASK_W = `PKD_MAX_LANES;
  localparam LANE_W = `PKD_LANE_W;
  localparam LANE_BITS = $clog2(LANES);

  // One symbol of both polarizations: {Y h1, Y h0, X h1, X h0}
  localparam PAIR_W = 2 * SMP_CPX_W;
  localparam SYMBOL_W = 2 * PAIR_W;

  // The filter reaches back SPAN - 1 symbols behind the output symbol.
  localparam SPAN = (TAPS + 1) / 2;
  localparam HIST_DEPTH = (SPAN - 2) / LANES + 1;
  localparam HIST_INDEX_W = (HIST_DEPTH > 1) ? $clog2(HIST_DEPTH) : 1;

  // Products are sign-extended to the accumulator width in pkd_cmul.
  localparam ACC_W = 32;
  localparam PROD_W = ACC_W;
  localparam TERMS = 2 * TAPS;
  localparam ROUND_SHIFT = 12;
  localparam PIPE_DEPTH = 7;

  localparam signed [SYM_W-1:0] SYM_MAX = {1'b0, {(SYM_W - 1) {1'b1}}};
  localparam signed [SYM_W-1:0] SYM_MIN = {1'b1, {(SYM_W - 1) {1'b0}}};

  // Centre spike on hxx[7] and hyy[7]
  localparam CENTRE = (TAPS - 1) / 2;
  localparam [TAP_CPX_W-1:0] TAP_ONE = 32'd16384;
  localparam [TAPS_BUS_W-1:0] TAPS_RESET =
      ({{(TAPS_BUS_W - TAP_CPX_W) {1'b0}}, TAP_ONE} << ((0 * TAPS + CENTRE) * TAP_CPX_W)) |
      ({{(TAPS_BUS_W - TAP_CPX_W) {1'b0}}, TAP_ONE} << ((3 * TAPS + CENTRE) * TAP_CPX_W));

  // --------------------------------------------------------------------------
  // Tap copy
  // --------------------------------------------------------------------------
  // The products run a stage behind the window registers, so they read the
  // copy one cycle late to keep the tap set that the beat arrived with.
  reg [TAPS_BUS_W-1:0] tap_copy_reg;
  reg [TAPS_BUS_W-1:0] tap_apply_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      tap_copy_reg  <= TAPS_RESET;
      tap_apply_reg <= TAPS_RESET;
    end else begin
      if (taps_load) begin
        tap_copy_reg <= taps;
      end
      tap_apply_reg <= tap_copy_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: input beat and lane selects
  // --------------------------------------------------------------------------
  reg                   in_valid_reg;
  reg [LANE_MASK_W-1:0] in_lane_valid_reg;
  reg [     LANE_W-1:0] in_head_reg;
  reg [   80*LANES-1:0] in_data_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      in_valid_reg      <= 1'b0;
      in_lane_valid_reg <= {LANE_MASK_W{1'b0}};
      in_head_reg       <= {LANE_W{1'b0}};
    end else begin
      in_valid_reg      <= s_valid;
      in_lane_valid_reg <= s_lane_valid;
      in_head_reg       <= s_head_lane;
    end
  end

  always @(posedge clk) begin
    in_data_reg <= s_data;
  end

  // --------------------------------------------------------------------------
  // Symbols of the registered beat
  // --------------------------------------------------------------------------
  wire [SYMBOL_W-1:0] current_symbol[0:LANES-1];

  genvar lane;
  genvar back;
  genvar depth;
  genvar out_pol;
  genvar in_pol;
  genvar tap;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_current
      assign current_symbol[lane] = {
        in_data_reg[(LANES+lane)*PAIR_W+:PAIR_W], in_data_reg[lane*PAIR_W+:PAIR_W]
      };
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Lane history
  // --------------------------------------------------------------------------
  // Depth 0 is the symbol that last occupied the lane in an earlier beat.
  wire [SYMBOL_W-1:0] history[0:HIST_DEPTH-1][0:LANES-1];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_history_lane
      for (depth = 0; depth < HIST_DEPTH; depth = depth + 1) begin : g_history_depth
        reg  [SYMBOL_W-1:0] history_reg;
        wire [SYMBOL_W-1:0] history_next;

        if (depth == 0) begin : g_newest
          assign history_next = current_symbol[lane];
        end else begin : g_older
          assign history_next = history[depth-1][lane];
        end

        always @(posedge clk) begin
          if (!aresetn) begin
            history_reg <= {SYMBOL_W{1'b0}};
          end else if (in_valid_reg && in_lane_valid_reg[lane]) begin
            history_reg <= history_next;
          end
        end

        assign history[depth][lane] = history_reg;
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Window selects
  // --------------------------------------------------------------------------
  // Symbol s - j of lane l sits in lane l - j. It is in the current beat when
  // lane l lies at least j places after the head, otherwise it is the history
  // entry that the wrap distance gives.
  reg [LANES*SPAN-1:0] use_current_next;
  reg [LANES*SPAN-1:0] use_current_reg;
  reg [LANES*SPAN*HIST_INDEX_W-1:0] hist_index_next;
  // Not read when the history holds one entry.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [LANES*SPAN*HIST_INDEX_W-1:0] hist_index_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  integer select_lane;
  integer select_back;
  reg [LANE_BITS-1:0] select_position;
  // Only the bits above the lane index give the history depth.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [LANE_BITS+HIST_INDEX_W-1:0] select_distance;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    for (select_lane = 0; select_lane < LANES; select_lane = select_lane + 1) begin
      select_position = select_lane[LANE_BITS-1:0] - s_head_lane[LANE_BITS-1:0];
      for (select_back = 0; select_back < SPAN; select_back = select_back + 1) begin
        use_current_next[select_lane*SPAN+select_back] = {{(5 - LANE_BITS) {1'b0}}, select_position} >= select_back[4:0];
        select_distance = select_back[LANE_BITS+HIST_INDEX_W-1:0] - {{HIST_INDEX_W{1'b0}}, select_position} - 1'b1;
        hist_index_next[(select_lane*SPAN+select_back)*HIST_INDEX_W+:HIST_INDEX_W] =
            select_distance[LANE_BITS+HIST_INDEX_W-1:LANE_BITS];
      end
    end
  end

  always @(posedge clk) begin
    use_current_reg <= use_current_next;
    hist_index_reg  <= hist_index_next;
  end

  // --------------------------------------------------------------------------
  // Stages 3 and 4: complex products
  // --------------------------------------------------------------------------
  // Product term index is in_pol * TAPS + tap.
  wire signed [PROD_W-1:0] product_re[0:LANES-1][0:1][0:TERMS-1];
  wire signed [PROD_W-1:0] product_im[0:LANES-1][0:1][0:TERMS-1];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_window_lane
      wire [SYMBOL_W-1:0] window[0:SPAN-1];
      for (back = 0; back < SPAN; back = back + 1) begin : g_window_back
        localparam SOURCE_LANE = (lane - back + LANES * SPAN) % LANES;
        localparam SELECT = lane * SPAN + back;
        wire [SYMBOL_W-1:0] older;

        // With one history entry the index bit is set only where the current
        // beat is used, so the entry is read without it.
        if (HIST_DEPTH == 1) begin : g_one_deep
          assign older = history[0][SOURCE_LANE];
        end else begin : g_deep
          wire [HIST_INDEX_W-1:0] hist_index = hist_index_reg[SELECT*HIST_INDEX_W+:HIST_INDEX_W];
          assign older = history[hist_index][SOURCE_LANE];
        end

        assign window[back] = use_current_reg[SELECT] ? current_symbol[SOURCE_LANE] : older;
      end

      for (out_pol = 0; out_pol < 2; out_pol = out_pol + 1) begin : g_out
        // Stage 2: window, one kept copy for each output
        (* keep *) reg [SYMBOL_W-1:0] window_reg[0:SPAN-1];

        integer window_back;

        always @(posedge clk) begin
          for (window_back = 0; window_back < SPAN; window_back = window_back + 1) begin
            window_reg[window_back] <= window[window_back];
          end
        end

        for (in_pol = 0; in_pol < 2; in_pol = in_pol + 1) begin : g_in
          for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
            // Tap k meets half 1 - k%2 of symbol s - k/2.
            localparam BACK = tap / 2;
            localparam HALF = 1 - (tap % 2);
            localparam SAMPLE_OFS = in_pol * PAIR_W + HALF * SMP_CPX_W;
            localparam TAP_OFS = ((out_pol * 2 + in_pol) * TAPS + tap) * TAP_CPX_W;

            wire [SMP_CPX_W-1:0] sample = window_reg[BACK][SAMPLE_OFS+:SMP_CPX_W];
            wire [TAP_CPX_W-1:0] coeff = tap_apply_reg[TAP_OFS+:TAP_CPX_W];

            pkd_cmul #(
                .A_W  (TAP_W),
                .B_W  (SMP_W),
                .P_W  (PROD_W),
                .SHIFT(0)
            ) u_cmul (
                .clk (clk),
                .a_re(coeff[TAP_W-1:0]),
                .a_im(coeff[TAP_CPX_W-1:TAP_W]),
                .b_re(sample[SMP_W-1:0]),
                .b_im(sample[SMP_CPX_W-1:SMP_W]),
                .p_re(product_re[lane][out_pol][in_pol*TAPS+tap]),
                .p_im(product_im[lane][out_pol][in_pol*TAPS+tap])
            );
          end
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Beat qualifiers
  // --------------------------------------------------------------------------
  // Index 0 is stage 2, index PIPE_DEPTH - 2 is the output.
  reg [PIPE_DEPTH-2:0] valid_pipe_reg;
  reg [LANE_MASK_W-1:0] lane_valid_pipe_reg[0:PIPE_DEPTH-2];
  reg [LANE_W-1:0] head_pipe_reg[0:PIPE_DEPTH-2];

  integer stage;

  always @(posedge clk) begin
    if (!aresetn) begin
      valid_pipe_reg <= {(PIPE_DEPTH - 1) {1'b0}};
      for (stage = 0; stage < PIPE_DEPTH - 1; stage = stage + 1) begin
        lane_valid_pipe_reg[stage] <= {LANE_MASK_W{1'b0}};
        head_pipe_reg[stage]       <= {LANE_W{1'b0}};
      end
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[PIPE_DEPTH-3:0], in_valid_reg};
      lane_valid_pipe_reg[0] <= in_lane_valid_reg;
      head_pipe_reg[0] <= in_head_reg;
      for (stage = 1; stage < PIPE_DEPTH - 1; stage = stage + 1) begin
        lane_valid_pipe_reg[stage] <= lane_valid_pipe_reg[stage-1];
        head_pipe_reg[stage]       <= head_pipe_reg[stage-1];
      end
    end
  end

  // Lane mask as seen by the rounding stage. Mask bits at and above LANES are
  // carried through but never select a lane.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANE_MASK_W-1:0] round_lane_valid = lane_valid_pipe_reg[PIPE_DEPTH-3];
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Stages 5 to 7: sums, rounding and saturation
  // --------------------------------------------------------------------------
  localparam LEVEL1 = TERMS / 2;
  localparam LEVEL2 = (LEVEL1 + 1) / 2;
  localparam LEVEL3 = LEVEL2 / 2;
  localparam LEVEL4 = LEVEL3 / 2;

  localparam signed [ACC_W-1:0] ROUND_CONST = 1 <<< (ROUND_SHIFT - 1);

  reg [SYM_W*2*2*LANES-1:0] out_data_reg;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_sum_lane
      for (out_pol = 0; out_pol < 2; out_pol = out_pol + 1) begin : g_sum_out
        reg signed [ACC_W-1:0] level1_re[0:LEVEL1-1];
        reg signed [ACC_W-1:0] level1_im[0:LEVEL1-1];
        reg signed [ACC_W-1:0] level2_re_reg[0:LEVEL2-1];
        reg signed [ACC_W-1:0] level2_im_reg[0:LEVEL2-1];
        reg signed [ACC_W-1:0] level3_re[0:LEVEL3-1];
        reg signed [ACC_W-1:0] level3_im[0:LEVEL3-1];
        reg signed [ACC_W-1:0] level4_re_reg[0:LEVEL4-1];
        reg signed [ACC_W-1:0] level4_im_reg[0:LEVEL4-1];

        integer n;

        // Two adder levels per stage
        always @* begin
          for (n = 0; n < LEVEL1; n = n + 1) begin
            level1_re[n] = product_re[lane][out_pol][2*n] + product_re[lane][out_pol][2*n+1];
            level1_im[n] = product_im[lane][out_pol][2*n] + product_im[lane][out_pol][2*n+1];
          end
        end

        always @(posedge clk) begin
          for (n = 0; n < LEVEL1 / 2; n = n + 1) begin
            level2_re_reg[n] <= level1_re[2*n] + level1_re[2*n+1];
            level2_im_reg[n] <= level1_im[2*n] + level1_im[2*n+1];
          end
          level2_re_reg[LEVEL2-1] <= level1_re[LEVEL1-1];
          level2_im_reg[LEVEL2-1] <= level1_im[LEVEL1-1];
        end

        always @* begin
          for (n = 0; n < LEVEL3; n = n + 1) begin
            level3_re[n] = level2_re_reg[2*n] + level2_re_reg[2*n+1];
            level3_im[n] = level2_im_reg[2*n] + level2_im_reg[2*n+1];
          end
        end

        always @(posedge clk) begin
          for (n = 0; n < LEVEL4; n = n + 1) begin
            level4_re_reg[n] <= level3_re[2*n] + level3_re[2*n+1];
            level4_im_reg[n] <= level3_im[2*n] + level3_im[2*n+1];
          end
        end

        // Final add with rounding
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [ACC_W-1:0] total_re = level4_re_reg[0] + level4_re_reg[1] + ROUND_CONST;
        wire signed [ACC_W-1:0] total_im = level4_im_reg[0] + level4_im_reg[1] + ROUND_CONST;
        /* verilator lint_on UNUSEDSIGNAL */
        wire signed [ACC_W-ROUND_SHIFT-1:0] scaled_re = total_re[ACC_W-1:ROUND_SHIFT];
        wire signed [ACC_W-ROUND_SHIFT-1:0] scaled_im = total_im[ACC_W-1:ROUND_SHIFT];

        // Saturation
        wire fits_re = (&scaled_re[ACC_W-ROUND_SHIFT-1:SYM_W-1]) |
            ~(|scaled_re[ACC_W-ROUND_SHIFT-1:SYM_W-1]);
        wire fits_im = (&scaled_im[ACC_W-ROUND_SHIFT-1:SYM_W-1]) |
            ~(|scaled_im[ACC_W-ROUND_SHIFT-1:SYM_W-1]);
        wire [SYM_W-1:0] clamp_re = scaled_re[ACC_W-ROUND_SHIFT-1] ? SYM_MIN : SYM_MAX;
        wire [SYM_W-1:0] clamp_im = scaled_im[ACC_W-ROUND_SHIFT-1] ? SYM_MIN : SYM_MAX;
        wire [SYM_W-1:0] sat_re = fits_re ? scaled_re[SYM_W-1:0] : clamp_re;
        wire [SYM_W-1:0] sat_im = fits_im ? scaled_im[SYM_W-1:0] : clamp_im;

        localparam OUT_OFS = (out_pol * LANES + lane) * SYM_CPX_W;

        always @(posedge clk) begin
          if (round_lane_valid[lane]) begin
            out_data_reg[OUT_OFS+:SYM_CPX_W] <= {sat_im, sat_re};
          end else begin
            out_data_reg[OUT_OFS+:SYM_CPX_W] <= {SYM_CPX_W{1'b0}};
          end
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign m_valid      = valid_pipe_reg[PIPE_DEPTH-2];
  assign m_lane_valid = lane_valid_pipe_reg[PIPE_DEPTH-2];
  assign m_head_lane  = head_pipe_reg[PIPE_DEPTH-2];
  assign m_data       = out_data_reg;

endmodule
