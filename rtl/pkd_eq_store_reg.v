// ============================================================================
// pkd_eq_store_reg.v : regressor of one symbol per beat for the store
// ============================================================================
`include "pkd_defines.vh"

module pkd_eq_store_reg #(
    parameter LANES = 16
) (
    input  wire                          clk,
    input  wire                          aresetn,
    input  wire                          q_valid,
    input  wire [    `PKD_MAX_LANES-1:0] q_lane_valid,
    input  wire [       `PKD_LANE_W-1:0] q_head_lane,
    input  wire [LANES*4*2*`PKD_EQ_REG_PART_W-1:0] q_data,
    input  wire                          st_valid,
    // Only the lane fields and the sync bit are read from the tag.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [        `PKD_TAG_W-1:0] st_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                          st_reg_valid,
    output wire [     `PKD_EQ_REG_W-1:0] st_regressor
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam TAPS = `PKD_MAX_TAPS;
  localparam SPAN = (TAPS + 1) / 2;
  localparam LANE_W = `PKD_LANE_W;
  localparam LANE_BITS = $clog2(LANES);
  localparam LANE_MASK_W = `PKD_MAX_LANES;
  localparam REG_CPX_W = 2 * `PKD_EQ_REG_PART_W;
  localparam QSYM_W = 4 * REG_CPX_W;
  localparam DATA_W = LANES * QSYM_W;
  localparam REG_W = `PKD_EQ_REG_W;

  // The quantized beat is one cycle after s_valid, so it waits the rest of
  // the way to the store input here.
  localparam DELAY = `PKD_EQ_REG_DELAY - 1;
  localparam CTRL_W = 1 + LANE_MASK_W + LANE_W;
  localparam integer LAST_LANE_VALUE = LANES - 1;
  localparam [LANE_W-1:0] LAST_LANE = LAST_LANE_VALUE[LANE_W-1:0];

  // --------------------------------------------------------------------------
  // Delay line
  // --------------------------------------------------------------------------
  reg [CTRL_W-1:0] ctrl_reg[1:DELAY];
  reg [DATA_W-1:0] data_reg[1:DELAY];

  always @(posedge clk) begin
    if (!aresetn) begin
      ctrl_reg[1] <= {CTRL_W{1'b0}};
    end else begin
      ctrl_reg[1] <= {q_valid, q_lane_valid, q_head_lane};
    end
  end

  always @(posedge clk) begin
    data_reg[1] <= q_data;
  end

  genvar stage;

  generate
    for (stage = 2; stage <= DELAY; stage = stage + 1) begin : g_delay
      always @(posedge clk) begin
        if (!aresetn) begin
          ctrl_reg[stage] <= {CTRL_W{1'b0}};
        end else begin
          ctrl_reg[stage] <= ctrl_reg[stage-1];
        end
      end

      always @(posedge clk) begin
        data_reg[stage] <= data_reg[stage-1];
      end
    end
  endgenerate

  wire                   late_valid = ctrl_reg[DELAY][CTRL_W-1];
  wire [LANE_MASK_W-1:0] late_lane_valid = ctrl_reg[DELAY][LANE_W+:LANE_MASK_W];
  wire [     LANE_W-1:0] late_head = ctrl_reg[DELAY][LANE_W-1:0];

  // --------------------------------------------------------------------------
  // Regressor lane and window
  // --------------------------------------------------------------------------
  wire               grid = st_tag[`PKD_TAG_GRID];
  wire [LANE_W-1:0]  grid_lane = st_tag[`PKD_TAG_GRID_LANE];
  wire [LANE_W-1:0]  reg_lane = grid ? grid_lane : LAST_LANE;
  wire [LANE_MASK_W-1:0] tag_lane_valid = st_tag[`PKD_TAG_LANE_VALID];

  wire [SPAN*QSYM_W-1:0] window;

  pkd_eq_window #(
      .LANES   (LANES),
      .SYMBOL_W(QSYM_W),
      .SPAN    (SPAN)
  ) u_window (
      .clk          (clk),
      .aresetn      (aresetn),
      .in_valid     (late_valid),
      .in_lane_valid(late_lane_valid),
      .in_head_lane (late_head),
      .in_data      (data_reg[DELAY]),
      .select_lane  (reg_lane),
      .window       (window)
  );

  // Tap 2m meets the later half of symbol s - m and tap 2m + 1 the earlier.
  wire [REG_W-1:0] regressor;

  genvar pol;
  genvar tap;

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
      for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
        localparam SYMBOL = tap / 2;
        localparam HALF = 1 - (tap % 2);
        assign regressor[(pol*TAPS+tap)*REG_CPX_W+:REG_CPX_W] =
            window[SYMBOL*QSYM_W+(pol*2+HALF)*REG_CPX_W+:REG_CPX_W];
      end
    end
  endgenerate

  // The window past tap 14 is not part of the regressor.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*REG_CPX_W-1:0] unused_halves = {
    window[(SPAN-1)*QSYM_W+2*REG_CPX_W+:REG_CPX_W], window[(SPAN-1)*QSYM_W+:REG_CPX_W]
  };
  /* verilator lint_on UNUSEDSIGNAL */

  wire lane_present = tag_lane_valid[{{(LANE_W - LANE_BITS) {1'b0}}, reg_lane[LANE_BITS-1:0]}];
  wire usable = st_valid && st_tag[`PKD_TAG_SYNC] && lane_present && late_valid;

  assign st_reg_valid = usable;
  assign st_regressor = usable ? regressor : {REG_W{1'b0}};

endmodule
