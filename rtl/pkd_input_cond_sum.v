// ============================================================================
// pkd_input_cond_sum.v : pipelined signed adder tree
// ============================================================================
`include "pkd_defines.vh"

module pkd_input_cond_sum #(
    parameter COUNT = 32,
    parameter IN_W  = 19
) (
    input  wire                                 clk,
    input  wire        [        COUNT*IN_W-1:0] in_data,
    output wire signed [IN_W+$clog2(COUNT)-1:0] out_sum
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam LEVELS = $clog2(COUNT);

  // --------------------------------------------------------------------------
  // Tree levels, registered after every second level and after the last
  // --------------------------------------------------------------------------
  genvar level;
  genvar item;

  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam ITEMS = COUNT >> level;
      localparam ITEM_W = IN_W + level;

      wire [ITEMS*ITEM_W-1:0] data;

      if (level == 0) begin : g_input
        assign data = in_data;
      end else begin : g_add
        localparam PREV_W = ITEM_W - 1;

        wire [ITEMS*ITEM_W-1:0] sums;

        for (item = 0; item < ITEMS; item = item + 1) begin : g_item
          wire signed [PREV_W-1:0] left = g_level[level-1].data[(2*item)*PREV_W+:PREV_W];
          wire signed [PREV_W-1:0] right = g_level[level-1].data[(2*item+1)*PREV_W+:PREV_W];
          wire signed [ITEM_W-1:0] total = left + right;

          assign sums[item*ITEM_W+:ITEM_W] = total;
        end

        if ((level % 2 == 0) || (level == LEVELS)) begin : g_stage
          reg [ITEMS*ITEM_W-1:0] sums_reg;

          always @(posedge clk) begin
            sums_reg <= sums;
          end

          assign data = sums_reg;
        end else begin : g_wire
          assign data = sums;
        end
      end
    end
  endgenerate

  assign out_sum = g_level[LEVELS].data;

endmodule
