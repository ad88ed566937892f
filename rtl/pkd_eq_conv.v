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
    // Bits 7:4 of the register are not a field.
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

  wire [RUN_W-1:0] hold = conv_ctrl[`PKD_EQ_CONV_HOLD];
  wire [RUN_W-1:0] hold_least = (hold == {RUN_W{1'b0}}) ? {{(RUN_W - 1) {1'b0}}, 1'b1} : hold;

  assign converged = (run_reg >= hold_least);
  assign conv_status = {11'd0, converged, run_reg, mean_reg};

endmodule
