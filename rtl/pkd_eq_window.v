// ============================================================================
// pkd_eq_window.v : symbol window of one lane across beats
// ============================================================================
`include "pkd_defines.vh"

module pkd_eq_window #(
    parameter LANES = 16,
    parameter SYMBOL_W = 48,
    parameter SPAN = 8
) (
    input  wire                      clk,
    input  wire                      aresetn,
    input  wire                      in_valid,
    // Lane fields are sized for 16 lanes, and a smaller build reads the low bits.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`PKD_MAX_LANES-1:0] in_lane_valid,
    input  wire [   `PKD_LANE_W-1:0] in_head_lane,
    input  wire [  LANES*SYMBOL_W-1:0] in_data,
    input  wire [   `PKD_LANE_W-1:0] select_lane,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [   SPAN*SYMBOL_W-1:0] window
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam LANE_BITS = $clog2(LANES);
  localparam HIST_DEPTH = (SPAN - 2) / LANES + 1;
  localparam HIST_INDEX_W = (HIST_DEPTH > 1) ? $clog2(HIST_DEPTH) : 1;
  localparam DISTANCE_W = LANE_BITS + HIST_INDEX_W + 1;

  genvar lane;
  genvar depth;

  // --------------------------------------------------------------------------
  // Lane history
  // --------------------------------------------------------------------------
  // Depth 0 holds the symbol that last occupied the lane in an earlier beat.
  wire [SYMBOL_W-1:0] history[0:HIST_DEPTH-1][0:LANES-1];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      for (depth = 0; depth < HIST_DEPTH; depth = depth + 1) begin : g_depth
        reg  [SYMBOL_W-1:0] history_reg;
        wire [SYMBOL_W-1:0] history_next;

        if (depth == 0) begin : g_newest
          assign history_next = in_data[lane*SYMBOL_W+:SYMBOL_W];
        end else begin : g_older
          assign history_next = history[depth-1][lane];
        end

        always @(posedge clk) begin
          if (!aresetn) begin
            history_reg <= {SYMBOL_W{1'b0}};
          end else if (in_valid && in_lane_valid[lane]) begin
            history_reg <= history_next;
          end
        end

        assign history[depth][lane] = history_reg;
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Window select
  // --------------------------------------------------------------------------
  // Symbol s - m sits in lane l - m. It is in the current beat when lane l
  // lies at least m places after the head, and otherwise it is the history
  // entry that the wrap distance gives.
  wire [LANE_BITS-1:0] position = select_lane[LANE_BITS-1:0] - in_head_lane[LANE_BITS-1:0];

  genvar back;

  generate
    for (back = 0; back < SPAN; back = back + 1) begin : g_back
      wire [LANE_BITS-1:0] source_lane = select_lane[LANE_BITS-1:0] - back[LANE_BITS-1:0];
      wire                 in_beat;
      wire [SYMBOL_W-1:0] older;

      if (back == 0) begin : g_own
        assign in_beat = 1'b1;
      end else begin : g_earlier
        assign in_beat = ({{(DISTANCE_W - LANE_BITS) {1'b0}}, position} >= back);
      end

      if (HIST_DEPTH == 1) begin : g_one_deep
        assign older = history[0][source_lane];
      end else begin : g_deep
        // The lane bits of the distance are not needed once the depth is known.
        /* verilator lint_off UNUSEDSIGNAL */
        wire [DISTANCE_W-1:0] distance =
            back[DISTANCE_W-1:0] - {{(DISTANCE_W - LANE_BITS) {1'b0}}, position} - 1'b1;
        /* verilator lint_on UNUSEDSIGNAL */
        wire [HIST_INDEX_W-1:0] hist_index = distance[LANE_BITS+HIST_INDEX_W-1:LANE_BITS];
        assign older = history[hist_index][source_lane];
      end

      assign window[back*SYMBOL_W+:SYMBOL_W] = in_beat ? in_data[source_lane*SYMBOL_W+:SYMBOL_W] : older;
    end
  endgenerate

endmodule
