// ============================================================================
// pkd_eq_conv.v : CMA convergence measure
// ============================================================================
`include "pkd_defines.vh"

module pkd_eq_conv (
    input  wire                        clk,
    input  wire                        aresetn,
    input  wire                        term_valid,
    input  wire [`PKD_EQ_MODE_W-1:0]   term_mode,
    input  wire [                15:0] term_cost,
    input  wire [`PKD_EQ_MODE_W-1:0]   mode,
    input  wire                        clear,
    // Bits 7:4 and 23 of the register are not fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`PKD_EQ_CONV_W-1:0]   conv_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [                31:0] conv_status,
    output wire                        converged
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam MODE_W = `PKD_EQ_MODE_W;
  localparam COST_W = 16;
  localparam LOG_MIN = 4;
  localparam LOG_MAX = 10;
  localparam COUNT_W = LOG_MAX + 1;
  localparam SUM_W = COST_W + LOG_MAX;
  localparam RUN_W = 4;
  localparam SMOOTH_W = COST_W + 4;
  localparam STALL_W = 3;

  localparam [MODE_W-1:0] MODE_CMA = `PKD_EQ_MODE_CMA;

  // --------------------------------------------------------------------------
  // Term delay, matching the gradient pipeline
  // --------------------------------------------------------------------------
  reg              stage1_valid_reg;
  reg              stage2_valid_reg;
  reg [COST_W-1:0] stage1_cost_reg;
  reg [COST_W-1:0] stage2_cost_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      stage1_valid_reg <= 1'b0;
      stage2_valid_reg <= 1'b0;
    end else begin
      stage1_valid_reg <= term_valid && (term_mode == MODE_CMA);
      stage2_valid_reg <= stage1_valid_reg;
    end
  end

  always @(posedge clk) begin
    stage1_cost_reg <= term_cost;
    stage2_cost_reg <= stage1_cost_reg;
  end

  // --------------------------------------------------------------------------
  // Block sum
  // --------------------------------------------------------------------------
  wire [3:0] log_field = conv_ctrl[`PKD_EQ_CONV_LOG];
  wire [3:0] log_terms = (log_field < LOG_MIN) ? LOG_MIN[3:0] :
      (log_field > LOG_MAX) ? LOG_MAX[3:0] : log_field;
  wire [COUNT_W-1:0] block_terms = {{(COUNT_W - 1) {1'b0}}, 1'b1} << log_terms;

  reg [  SUM_W-1:0] sum_reg;
  reg [COUNT_W-1:0] count_reg;
  reg               done_reg;
  reg [  SUM_W-1:0] block_sum_reg;
  reg [        3:0] block_log_reg;

  wire add = stage2_valid_reg && (mode == MODE_CMA);
  wire [SUM_W-1:0] sum_next = sum_reg + {{(SUM_W - COST_W) {1'b0}}, stage2_cost_reg};
  wire [COUNT_W-1:0] count_next = count_reg + 1'b1;
  wire block_done = add && (count_next >= block_terms);

  always @(posedge clk) begin
    if (!aresetn || clear) begin
      sum_reg   <= {SUM_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      done_reg  <= 1'b0;
    end else begin
      done_reg <= block_done;
      if (block_done) begin
        sum_reg   <= {SUM_W{1'b0}};
        count_reg <= {COUNT_W{1'b0}};
      end else if (add) begin
        sum_reg   <= sum_next;
        count_reg <= count_next;
      end
    end
  end

  always @(posedge clk) begin
    if (block_done) begin
      block_sum_reg <= sum_next;
      block_log_reg <= log_terms;
    end
  end

  // --------------------------------------------------------------------------
  // Mean and run of passing blocks
  // --------------------------------------------------------------------------
  // The bits below the block length are dropped by the mean.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] mean_wide = block_sum_reg >> block_log_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [COST_W-1:0] mean = (|mean_wide[SUM_W-1:COST_W]) ? {COST_W{1'b1}} : mean_wide[COST_W-1:0];
  wire passes = (mean <= {8'd0, conv_ctrl[`PKD_EQ_CONV_THRESHOLD]});

  reg [COST_W-1:0] mean_reg;
  reg [ RUN_W-1:0] run_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      mean_reg <= {COST_W{1'b0}};
      run_reg  <= {RUN_W{1'b0}};
    end else begin
      if (done_reg) begin
        mean_reg <= mean;
      end
      if (clear) begin
        run_reg <= {RUN_W{1'b0}};
      end else if (done_reg) begin
        if (!passes) begin
          run_reg <= {RUN_W{1'b0}};
        end else if (run_reg != {RUN_W{1'b1}}) begin
          run_reg <= run_reg + 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Smoothed mean, low mark and stall count
  // --------------------------------------------------------------------------
  // V' = V + floor((16m - V)/4) is formed as 4m + floor(3V/4), and the new low
  // test V' <= F - 16 as 4m <= F - 16 - floor(3V/4). Both right-hand terms
  // trail V and F by two cycles, which is safe because blocks of at least 16
  // terms are at least 16 cycles apart.
  localparam [SMOOTH_W:0] COST_UNIT = 16;

  reg                update_reg;
  reg                started_reg;
  reg [SMOOTH_W-1:0] smooth_reg;
  reg [SMOOTH_W-1:0] low_reg;
  reg [ STALL_W-1:0] stall_reg;
  reg [SMOOTH_W-1:0] smooth_part_reg;
  reg [  SMOOTH_W:0] low_less_reg;
  reg [  SMOOTH_W:0] low_margin_reg;

  // The two bits below the quarter are dropped by the floor.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SMOOTH_W+1:0] smooth_triple = {2'b00, smooth_reg} + {1'b0, smooth_reg, 1'b0};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SMOOTH_W-1:0] mean_quad = {2'b00, mean_reg, 2'b00};
  wire [SMOOTH_W-1:0] smooth_next = mean_quad + smooth_part_reg;
  wire                new_low = ($signed({1'b0, mean_quad}) <= $signed(low_margin_reg));

  always @(posedge clk) begin
    smooth_part_reg <= smooth_triple[SMOOTH_W+1:2];
    low_less_reg    <= {1'b0, low_reg} - COST_UNIT;
    low_margin_reg  <= low_less_reg - {1'b0, smooth_part_reg};
  end

  always @(posedge clk) begin
    if (!aresetn || clear) begin
      update_reg <= 1'b0;
    end else begin
      update_reg <= done_reg;
    end
  end

  always @(posedge clk) begin
    if (!aresetn || clear) begin
      started_reg <= 1'b0;
      smooth_reg  <= {SMOOTH_W{1'b0}};
      low_reg     <= {SMOOTH_W{1'b0}};
      stall_reg   <= {STALL_W{1'b0}};
    end else if (update_reg) begin
      started_reg <= 1'b1;
      if (!started_reg) begin
        smooth_reg <= {mean_reg, 4'd0};
        low_reg    <= {mean_reg, 4'd0};
        stall_reg  <= {STALL_W{1'b0}};
      end else begin
        smooth_reg <= smooth_next;
        if (new_low) begin
          low_reg   <= smooth_next;
          stall_reg <= {STALL_W{1'b0}};
        end else if (stall_reg != {STALL_W{1'b1}}) begin
          stall_reg <= stall_reg + 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Convergence
  // --------------------------------------------------------------------------
  wire [RUN_W-1:0] hold = conv_ctrl[`PKD_EQ_CONV_HOLD];
  wire [RUN_W-1:0] hold_least = (hold == {RUN_W{1'b0}}) ? {{(RUN_W - 1) {1'b0}}, 1'b1} : hold;

  wire [STALL_W-1:0] settle = conv_ctrl[`PKD_EQ_CONV_SETTLE];
  wire [STALL_W-1:0] settle_least = (settle == {STALL_W{1'b0}}) ? {{(STALL_W - 1) {1'b0}}, 1'b1} : settle;

  wire       smooth_high = |smooth_reg[SMOOTH_W-1:12];
  wire [7:0] average = smooth_high ? 8'hFF : smooth_reg[11:4];
  wire       below_ceiling = !smooth_high &&
      (smooth_reg[11:0] <= {conv_ctrl[`PKD_EQ_CONV_CEILING], 4'd0});
  wire       settled = (stall_reg >= settle_least) && below_ceiling;

  assign converged = (run_reg >= hold_least) || settled;
  assign conv_status = {average, stall_reg, converged, run_reg, mean_reg};

endmodule
