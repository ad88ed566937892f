// ============================================================================
// pkd_phase_prefix.v : unwrapped phase and its prefix sums
// ============================================================================
`include "pkd_defines.vh"

module pkd_phase_prefix #(
    parameter LANES = 16
) (
    input  wire                          clk,
    input  wire                          aresetn,
    input  wire                          s_valid,
    input  wire [LANES*`PKD_PHASE_W-1:0] s_phase,
    output wire [          LANES*24-1:0] m_unwrapped,
    output wire [          LANES*24-1:0] m_sum
);

  // ==========================================================================
  // Widths and prefix levels
  // ==========================================================================
  localparam PHASE_W = `PKD_PHASE_W;
  localparam ACC_W = 24;
  localparam LEVELS = (LANES > 8) ? 4 : (LANES > 4) ? 3 : (LANES > 2) ? 2 : 1;
  localparam LEVELS_FIRST = (LEVELS + 1) / 2;

  // ==========================================================================
  // Stage 1: wrapped differences
  // ==========================================================================
  reg [PHASE_W-1:0] last_phase_reg;
  reg [LANES*ACC_W-1:0] diff_reg;
  reg valid_1_reg;
  integer lane;

  always @(posedge clk) begin
    if (!aresetn) begin
      last_phase_reg <= {PHASE_W{1'b0}};
      valid_1_reg    <= 1'b0;
    end else begin
      valid_1_reg <= s_valid;
      if (s_valid) begin
        last_phase_reg <= s_phase[(LANES-1)*PHASE_W+:PHASE_W];
      end
    end
  end

  reg [LANES*ACC_W-1:0] diff_next;
  reg [PHASE_W-1:0] step;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane == 0) begin
        step = s_phase[0+:PHASE_W] - last_phase_reg;
      end else begin
        step = s_phase[lane*PHASE_W+:PHASE_W] - s_phase[(lane-1)*PHASE_W+:PHASE_W];
      end
      diff_next[lane*ACC_W+:ACC_W] = {{(ACC_W - PHASE_W) {step[PHASE_W-1]}}, step};
    end
  end

  always @(posedge clk) begin
    diff_reg <= diff_next;
  end

  // ==========================================================================
  // Stages 2 and 3: prefix sums of the differences
  // ==========================================================================
  reg [LANES*ACC_W-1:0] diff_prefix_a;
  reg [LANES*ACC_W-1:0] diff_prefix_b;
  reg [LANES*ACC_W-1:0] diff_2_reg;
  reg [LANES*ACC_W-1:0] diff_3_reg;
  reg valid_2_reg;
  reg valid_3_reg;
  integer level;

  always @* begin
    diff_prefix_a = diff_reg;
    for (level = 0; level < LEVELS_FIRST; level = level + 1) begin
      for (lane = LANES - 1; lane >= (1 << level); lane = lane - 1) begin
        diff_prefix_a[lane*ACC_W+:ACC_W] = diff_prefix_a[lane*ACC_W+:ACC_W]
                                         + diff_prefix_a[(lane-(1<<level))*ACC_W+:ACC_W];
      end
    end
  end

  always @* begin
    diff_prefix_b = diff_2_reg;
    for (level = LEVELS_FIRST; level < LEVELS; level = level + 1) begin
      for (lane = LANES - 1; lane >= (1 << level); lane = lane - 1) begin
        diff_prefix_b[lane*ACC_W+:ACC_W] = diff_prefix_b[lane*ACC_W+:ACC_W]
                                         + diff_prefix_b[(lane-(1<<level))*ACC_W+:ACC_W];
      end
    end
  end

  always @(posedge clk) begin
    diff_2_reg <= diff_prefix_a;
    diff_3_reg <= diff_prefix_b;
  end

  // ==========================================================================
  // Stage 4: unwrapped phase
  // ==========================================================================
  reg [ACC_W-1:0] unwrap_base_reg;
  reg [LANES*ACC_W-1:0] unwrap_reg;
  reg valid_4_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      valid_2_reg     <= 1'b0;
      valid_3_reg     <= 1'b0;
      valid_4_reg     <= 1'b0;
      unwrap_base_reg <= {ACC_W{1'b0}};
    end else begin
      valid_2_reg <= valid_1_reg;
      valid_3_reg <= valid_2_reg;
      valid_4_reg <= valid_3_reg;
      if (valid_3_reg) begin
        unwrap_base_reg <= unwrap_base_reg + diff_3_reg[(LANES-1)*ACC_W+:ACC_W];
      end
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      unwrap_reg[lane*ACC_W+:ACC_W] <= unwrap_base_reg + diff_3_reg[lane*ACC_W+:ACC_W];
    end
  end

  // ==========================================================================
  // Stages 5 and 6: prefix sums of the unwrapped phase
  // ==========================================================================
  reg [LANES*ACC_W-1:0] sum_prefix_a;
  reg [LANES*ACC_W-1:0] sum_prefix_b;
  reg [LANES*ACC_W-1:0] sum_5_reg;
  reg [LANES*ACC_W-1:0] sum_6_reg;
  reg [LANES*ACC_W-1:0] unwrap_5_reg;
  reg [LANES*ACC_W-1:0] unwrap_6_reg;
  reg valid_5_reg;
  reg valid_6_reg;

  always @* begin
    sum_prefix_a = unwrap_reg;
    for (level = 0; level < LEVELS_FIRST; level = level + 1) begin
      for (lane = LANES - 1; lane >= (1 << level); lane = lane - 1) begin
        sum_prefix_a[lane*ACC_W+:ACC_W] = sum_prefix_a[lane*ACC_W+:ACC_W]
                                        + sum_prefix_a[(lane-(1<<level))*ACC_W+:ACC_W];
      end
    end
  end

  always @* begin
    sum_prefix_b = sum_5_reg;
    for (level = LEVELS_FIRST; level < LEVELS; level = level + 1) begin
      for (lane = LANES - 1; lane >= (1 << level); lane = lane - 1) begin
        sum_prefix_b[lane*ACC_W+:ACC_W] = sum_prefix_b[lane*ACC_W+:ACC_W]
                                        + sum_prefix_b[(lane-(1<<level))*ACC_W+:ACC_W];
      end
    end
  end

  always @(posedge clk) begin
    sum_5_reg    <= sum_prefix_a;
    sum_6_reg    <= sum_prefix_b;
    unwrap_5_reg <= unwrap_reg;
    unwrap_6_reg <= unwrap_5_reg;
  end

  // ==========================================================================
  // Stage 7: running sum
  // ==========================================================================
  reg [ACC_W-1:0] sum_base_reg;
  reg [LANES*ACC_W-1:0] sum_7_reg;
  reg [LANES*ACC_W-1:0] unwrap_7_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      valid_5_reg  <= 1'b0;
      valid_6_reg  <= 1'b0;
      sum_base_reg <= {ACC_W{1'b0}};
    end else begin
      valid_5_reg <= valid_4_reg;
      valid_6_reg <= valid_5_reg;
      if (valid_6_reg) begin
        sum_base_reg <= sum_base_reg + sum_6_reg[(LANES-1)*ACC_W+:ACC_W];
      end
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      sum_7_reg[lane*ACC_W+:ACC_W] <= sum_base_reg + sum_6_reg[lane*ACC_W+:ACC_W];
    end
    unwrap_7_reg <= unwrap_6_reg;
  end

  assign m_unwrapped = unwrap_7_reg;
  assign m_sum = sum_7_reg;

endmodule
