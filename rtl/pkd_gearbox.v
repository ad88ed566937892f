// ============================================================================
// pkd_gearbox.v : T/2 sample pairing into symbol lanes
// ============================================================================
`include "pkd_defines.vh"

module pkd_gearbox #(
    parameter LANES   = 16,
    parameter OUT_MAX = 31,
    parameter COUNT_W = 5
) (
    input  wire                                        clk,
    input  wire                                        aresetn,
    input  wire                                        in_valid,
    input  wire [                         COUNT_W-1:0] in_count,
    input  wire [`PKD_POLS*OUT_MAX*`PKD_SMP_CPX_W-1:0] in_data,
    output wire                                        m_valid,
    output wire [                  `PKD_MAX_LANES-1:0] m_lane_valid,
    output wire [                     `PKD_LANE_W-1:0] m_head_lane,
    output wire [                        80*LANES-1:0] m_data
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam CPX_W = `PKD_SMP_CPX_W;
  localparam PAIR_W = 2 * CPX_W;
  localparam SLOTS = 2 * LANES;
  localparam LANE_BITS = $clog2(LANES);
  localparam TOTAL_W = COUNT_W + 1;
  localparam SYMBOL_W = TOTAL_W - 1;
  localparam POL_SLOTS_W = SLOTS * CPX_W;
  localparam integer LANE_MASK_VALUE = LANES - 1;
  localparam [LANE_BITS-1:0] LANE_MASK = LANE_MASK_VALUE[LANE_BITS-1:0];

  // ==========================================================================
  // Stage 1: pair samples with the carried one
  // ==========================================================================
  reg carry_reg;
  reg carry_next;
  reg [LANE_BITS-1:0] head_reg;
  reg [LANE_BITS-1:0] head_next;
  reg [CPX_W-1:0] carry_sample_reg[0:`PKD_POLS-1];

  wire [TOTAL_W-1:0] total = {1'b0, in_count} + {{COUNT_W{1'b0}}, carry_reg};
  wire [SYMBOL_W-1:0] symbols = total[TOTAL_W-1:1];

  always @* begin
    carry_next = carry_reg;
    head_next  = head_reg;
    if (in_valid) begin
      carry_next = total[0];
      head_next  = head_reg + symbols[LANE_BITS-1:0];
    end
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      carry_reg <= 1'b0;
      head_reg  <= {LANE_BITS{1'b0}};
    end else begin
      carry_reg <= carry_next;
      head_reg  <= head_next;
    end
  end

  reg [`PKD_POLS*POL_SLOTS_W-1:0] slots_reg;
  reg [SYMBOL_W-1:0] symbols_reg;
  reg [LANE_BITS-1:0] head_1_reg;
  reg valid_1_reg;

  // The last sample of the beat can only be one of three, because the count
  // is OUT_MAX - 2, OUT_MAX - 1 or OUT_MAX.
  localparam integer COUNT_MID_VALUE = OUT_MAX - 1;
  localparam [COUNT_W-1:0] COUNT_HIGH = OUT_MAX[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_MID = COUNT_MID_VALUE[COUNT_W-1:0];

  genvar pol;
  genvar slot;

  generate
    for (pol = 0; pol < `PKD_POLS; pol = pol + 1) begin : g_pol
      wire [CPX_W-1:0] sample_high = in_data[((pol*OUT_MAX)+OUT_MAX-1)*CPX_W+:CPX_W];
      wire [CPX_W-1:0] sample_mid = in_data[((pol*OUT_MAX)+OUT_MAX-2)*CPX_W+:CPX_W];
      wire [CPX_W-1:0] sample_low = in_data[((pol*OUT_MAX)+OUT_MAX-3)*CPX_W+:CPX_W];
      wire [CPX_W-1:0] final_sample = (in_count == COUNT_HIGH) ? sample_high :
                                      (in_count == COUNT_MID) ? sample_mid : sample_low;

      always @(posedge clk) begin
        if (in_valid && total[0]) begin
          carry_sample_reg[pol] <= final_sample;
        end
      end

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        wire [CPX_W-1:0] straight;
        wire [CPX_W-1:0] shifted;

        if (slot < OUT_MAX) begin : g_straight
          assign straight = in_data[((pol*OUT_MAX)+slot)*CPX_W+:CPX_W];
        end else begin : g_straight_none
          assign straight = {CPX_W{1'b0}};
        end

        if (slot == 0) begin : g_shift_carry
          assign shifted = carry_sample_reg[pol];
        end else if (slot - 1 < OUT_MAX) begin : g_shift
          assign shifted = in_data[((pol*OUT_MAX)+slot-1)*CPX_W+:CPX_W];
        end else begin : g_shift_none
          assign shifted = {CPX_W{1'b0}};
        end

        always @(posedge clk) begin
          slots_reg[pol*POL_SLOTS_W+slot*CPX_W+:CPX_W] <= carry_reg ? shifted : straight;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    symbols_reg <= symbols;
    head_1_reg  <= head_reg;
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      valid_1_reg <= 1'b0;
    end else begin
      valid_1_reg <= in_valid;
    end
  end

  // ==========================================================================
  // Stage 2: rotate symbols into their lanes
  // ==========================================================================
  reg [80*LANES-1:0] data_reg;
  reg [`PKD_MAX_LANES-1:0] lane_valid_reg;
  reg [`PKD_LANE_W-1:0] head_2_reg;
  reg valid_2_reg;

  wire [80*LANES-1:0] data_next;
  wire [`PKD_MAX_LANES-1:0] lane_valid_next;
  wire [`PKD_LANE_W-1:0] head_1_wide;

  generate
    if (LANE_BITS < `PKD_LANE_W) begin : g_head_extend
      assign head_1_wide = {{(`PKD_LANE_W - LANE_BITS) {1'b0}}, head_1_reg};
    end else begin : g_head_full
      assign head_1_wide = head_1_reg;
    end
  endgenerate

  genvar lane;

  generate
    for (lane = 0; lane < `PKD_MAX_LANES; lane = lane + 1) begin : g_lane
      if (lane < LANES) begin : g_used
        localparam [LANE_BITS-1:0] LANE_INDEX = lane;

        wire [LANE_BITS-1:0] position = (LANE_INDEX - head_1_reg) & LANE_MASK;
        wire [SYMBOL_W-1:0] position_wide = {{(SYMBOL_W - LANE_BITS) {1'b0}}, position};
        wire occupied = position_wide < symbols_reg;

        assign lane_valid_next[lane] = occupied;

        for (pol = 0; pol < `PKD_POLS; pol = pol + 1) begin : g_pol
          wire [PAIR_W-1:0] pair = slots_reg[pol*POL_SLOTS_W+position*PAIR_W+:PAIR_W];

          assign data_next[(pol*LANES+lane)*PAIR_W+:PAIR_W] = occupied ? pair : {PAIR_W{1'b0}};
        end
      end else begin : g_unused
        assign lane_valid_next[lane] = 1'b0;
      end
    end
  endgenerate

  always @(posedge clk) begin
    data_reg <= data_next;
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      lane_valid_reg <= {`PKD_MAX_LANES{1'b0}};
      head_2_reg     <= {`PKD_LANE_W{1'b0}};
      valid_2_reg    <= 1'b0;
    end else begin
      lane_valid_reg <= valid_1_reg ? lane_valid_next : {`PKD_MAX_LANES{1'b0}};
      head_2_reg     <= head_1_wide;
      valid_2_reg    <= valid_1_reg;
    end
  end

  assign m_valid = valid_2_reg;
  assign m_lane_valid = lane_valid_reg;
  assign m_head_lane = head_2_reg;
  assign m_data = data_reg;

endmodule
