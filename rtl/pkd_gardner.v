// ============================================================================
// pkd_gardner.v : Gardner timing error and energy sums per beat
// ============================================================================
`include "pkd_defines.vh"

module pkd_gardner #(
    parameter LANES = 16
) (
    input  wire                             clk,
    input  wire                             aresetn,
    input  wire                             in_valid,
    // Lanes from LANES up are never valid, and the head lane is below LANES.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        [`PKD_MAX_LANES-1:0] in_lane_valid,
    input  wire        [   `PKD_LANE_W-1:0] in_head_lane,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        [      80*LANES-1:0] in_data,
    output wire                             out_valid,
    output wire signed [              26:0] out_error,
    output wire signed [              25:0] out_quad,
    output wire signed [              25:0] out_power
);

  // ==========================================================================
  // Widths and pipeline depth
  // ==========================================================================
  localparam SMP_W = `PKD_SMP_W;
  localparam CPX_W = `PKD_SMP_CPX_W;
  localparam PAIR_W = 2 * CPX_W;
  localparam BEAT_W = 80 * LANES;
  localparam LANE_BITS = $clog2(LANES);
  localparam DIFF_W = SMP_W + 1;
  localparam PRODUCT_W = DIFF_W + SMP_W;
  localparam SQUARE_W = 2 * SMP_W;
  localparam ERROR_TERM_W = PRODUCT_W + 1;
  localparam ENERGY_TERM_W = SQUARE_W + 1;
  localparam TERMS = 2 * `PKD_MAX_LANES;
  localparam STAGES = 6;

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================
  reg [STAGES:1] valid_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-1:1], in_valid};
    end
  end

  // ==========================================================================
  // Previous beat
  // ==========================================================================
  // Only the lane before the head is read back, and it always held a symbol
  // of the previous beat, so the data need no reset; the flag covers the
  // first beat after reset.
  reg [BEAT_W-1:0] held_reg;
  reg              held_ok_reg;

  always @(posedge clk) begin
    if (in_valid) begin
      held_reg <= in_data;
    end
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      held_ok_reg <= 1'b0;
    end else if (in_valid) begin
      held_ok_reg <= 1'b1;
    end
  end

  // ==========================================================================
  // Stages 1 to 3: terms of each lane and polarization
  // ==========================================================================
  wire [ TERMS*ERROR_TERM_W-1:0] error_terms;
  wire [TERMS*ENERGY_TERM_W-1:0] quad_terms;
  wire [TERMS*ENERGY_TERM_W-1:0] power_terms;

  genvar pol;
  genvar lane;

  generate
    for (pol = 0; pol < `PKD_POLS; pol = pol + 1) begin : g_pol
      for (lane = 0; lane < `PKD_MAX_LANES; lane = lane + 1) begin : g_lane
        localparam TERM = pol * `PKD_MAX_LANES + lane;

        if (lane < LANES) begin : g_used
          localparam integer BEFORE = (lane + LANES - 1) % LANES;
          localparam [LANE_BITS-1:0] LANE_INDEX = lane;

          // Previous symbol in stream order
          wire [PAIR_W-1:0] pair = in_data[(pol*LANES+lane)*PAIR_W+:PAIR_W];
          wire [PAIR_W-1:0] pair_before = in_data[(pol*LANES+BEFORE)*PAIR_W+:PAIR_W];
          wire [PAIR_W-1:0] held_before = held_reg[(pol*LANES+BEFORE)*PAIR_W+:PAIR_W];
          wire is_head = (in_head_lane[LANE_BITS-1:0] == LANE_INDEX);
          wire [PAIR_W-1:0] previous = !is_head ? pair_before :
                                       held_ok_reg ? held_before : {PAIR_W{1'b0}};
          wire keep = in_valid && in_lane_valid[lane];

          wire signed [SMP_W-1:0] on_i = pair[0+:SMP_W];
          wire signed [SMP_W-1:0] on_q = pair[SMP_W+:SMP_W];
          wire signed [SMP_W-1:0] off_i = pair[CPX_W+:SMP_W];
          wire signed [SMP_W-1:0] off_q = pair[CPX_W+SMP_W+:SMP_W];
          wire signed [SMP_W-1:0] last_on_i = previous[0+:SMP_W];
          wire signed [SMP_W-1:0] last_on_q = previous[SMP_W+:SMP_W];
          wire signed [SMP_W-1:0] last_off_i = previous[CPX_W+:SMP_W];
          wire signed [SMP_W-1:0] last_off_q = previous[CPX_W+SMP_W+:SMP_W];

          // Stage 1: differences, lanes without a symbol forced to zero
          reg signed [DIFF_W-1:0] diff_i_reg;
          reg signed [DIFF_W-1:0] diff_q_reg;
          reg signed [SMP_W-1:0] mid_i_reg;
          reg signed [SMP_W-1:0] mid_q_reg;
          reg signed [SMP_W-1:0] on_i_reg;
          reg signed [SMP_W-1:0] on_q_reg;
          reg signed [SMP_W-1:0] off_i_reg;
          reg signed [SMP_W-1:0] off_q_reg;

          always @(posedge clk) begin
            if (keep) begin
              diff_i_reg <= {last_on_i[SMP_W-1], last_on_i} - {on_i[SMP_W-1], on_i};
              diff_q_reg <= {last_on_q[SMP_W-1], last_on_q} - {on_q[SMP_W-1], on_q};
              mid_i_reg  <= last_off_i;
              mid_q_reg  <= last_off_q;
              on_i_reg   <= on_i;
              on_q_reg   <= on_q;
              off_i_reg  <= off_i;
              off_q_reg  <= off_q;
            end else begin
              diff_i_reg <= {DIFF_W{1'b0}};
              diff_q_reg <= {DIFF_W{1'b0}};
              mid_i_reg  <= {SMP_W{1'b0}};
              mid_q_reg  <= {SMP_W{1'b0}};
              on_i_reg   <= {SMP_W{1'b0}};
              on_q_reg   <= {SMP_W{1'b0}};
              off_i_reg  <= {SMP_W{1'b0}};
              off_q_reg  <= {SMP_W{1'b0}};
            end
          end

          // Stage 2: products
          reg signed [PRODUCT_W-1:0] cross_i_reg;
          reg signed [PRODUCT_W-1:0] cross_q_reg;
          reg signed [ SQUARE_W-1:0] on_i_sq_reg;
          reg signed [ SQUARE_W-1:0] on_q_sq_reg;
          reg signed [ SQUARE_W-1:0] off_i_sq_reg;
          reg signed [ SQUARE_W-1:0] off_q_sq_reg;

          always @(posedge clk) begin
            cross_i_reg  <= diff_i_reg * mid_i_reg;
            cross_q_reg  <= diff_q_reg * mid_q_reg;
            on_i_sq_reg  <= on_i_reg * on_i_reg;
            on_q_sq_reg  <= on_q_reg * on_q_reg;
            off_i_sq_reg <= off_i_reg * off_i_reg;
            off_q_sq_reg <= off_q_reg * off_q_reg;
          end

          // Stage 3: terms. A sum of two squares fits the width of one square,
          // because a square is at most 511 squared.
          wire signed [SQUARE_W-1:0] on_energy = on_i_sq_reg + on_q_sq_reg;
          wire signed [SQUARE_W-1:0] off_energy = off_i_sq_reg + off_q_sq_reg;

          reg signed [ERROR_TERM_W-1:0] error_reg;
          reg signed [ENERGY_TERM_W-1:0] quad_reg;
          reg signed [ENERGY_TERM_W-1:0] power_reg;

          always @(posedge clk) begin
            error_reg <= {cross_i_reg[PRODUCT_W-1], cross_i_reg} +
                {cross_q_reg[PRODUCT_W-1], cross_q_reg};
            quad_reg <= {on_energy[SQUARE_W-1], on_energy} - {off_energy[SQUARE_W-1], off_energy};
            power_reg <= {on_energy[SQUARE_W-1], on_energy} + {off_energy[SQUARE_W-1], off_energy};
          end

          assign error_terms[TERM*ERROR_TERM_W+:ERROR_TERM_W]   = error_reg;
          assign quad_terms[TERM*ENERGY_TERM_W+:ENERGY_TERM_W]  = quad_reg;
          assign power_terms[TERM*ENERGY_TERM_W+:ENERGY_TERM_W] = power_reg;
        end else begin : g_unused
          assign error_terms[TERM*ERROR_TERM_W+:ERROR_TERM_W]   = {ERROR_TERM_W{1'b0}};
          assign quad_terms[TERM*ENERGY_TERM_W+:ENERGY_TERM_W]  = {ENERGY_TERM_W{1'b0}};
          assign power_terms[TERM*ENERGY_TERM_W+:ENERGY_TERM_W] = {ENERGY_TERM_W{1'b0}};
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Stages 4 to 6: sums over lanes and polarizations
  // ==========================================================================
  pkd_gardner_sum #(
      .IN_W(ERROR_TERM_W)
  ) u_error_sum (
      .clk     (clk),
      .in_terms(error_terms),
      .out_sum (out_error)
  );

  pkd_gardner_sum #(
      .IN_W(ENERGY_TERM_W)
  ) u_quad_sum (
      .clk     (clk),
      .in_terms(quad_terms),
      .out_sum (out_quad)
  );

  pkd_gardner_sum #(
      .IN_W(ENERGY_TERM_W)
  ) u_power_sum (
      .clk     (clk),
      .in_terms(power_terms),
      .out_sum (out_power)
  );

  assign out_valid = valid_reg[STAGES];

endmodule
