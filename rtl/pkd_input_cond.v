// ============================================================================
// pkd_input_cond.v : DC removal, I/Q correction and AGC
// ============================================================================
`include "pkd_defines.vh"

module pkd_input_cond #(
    parameter LANES = 16
) (
    input  wire                clk,
    input  wire                aresetn,
    input  wire                s_valid,
    input  wire [64*LANES-1:0] s_data,
    input  wire [         2:0] cond_enable,
    input  wire [         3:0] cond_dc_shift,
    input  wire [         3:0] cond_iq_shift,
    input  wire [         3:0] cond_agc_shift,
    input  wire [         9:0] cond_agc_target,
    output wire                m_valid,
    output wire [80*LANES-1:0] m_data
);

  // ==========================================================================
  // Sizes and pipeline depths
  // ==========================================================================
  localparam SAMPLES = 2 * LANES;
  localparam LOG2_SAMPLES = $clog2(SAMPLES);
  localparam TREE_STAGES = (LOG2_SAMPLES + 1) / 2;

  localparam OUT_STAGE = 5;
  localparam STAT_STAGE = 5 + TREE_STAGES;
  localparam UPDATE_DELAY = STAT_STAGE + 1;
  localparam QUEUE_DEPTH = UPDATE_DELAY;
  localparam INDEX_W = $clog2(QUEUE_DEPTH + 1);
  localparam COUNT_W = $clog2(UPDATE_DELAY + 1);
  localparam [COUNT_W-1:0] DELAY_COUNT = UPDATE_DELAY[COUNT_W-1:0];

  localparam IN_POL_W = SAMPLES * `PKD_IN_CPX_W;
  localparam OUT_POL_W = SAMPLES * `PKD_SMP_CPX_W;

  localparam ENABLE_DC = 0;
  localparam ENABLE_IQ = 1;
  localparam ENABLE_AGC = 2;

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================
  reg  [STAT_STAGE:1] valid_reg;
  wire [STAT_STAGE:1] valid_next = {valid_reg[STAT_STAGE-1:1], s_valid};

  always @(posedge clk) begin
    if (!aresetn) begin
      valid_reg <= {STAT_STAGE{1'b0}};
    end else begin
      valid_reg <= valid_next;
    end
  end

  assign m_valid = valid_reg[OUT_STAGE];

  // ==========================================================================
  // Update schedule
  // ==========================================================================
  // Beat k + UPDATE_DELAY pops the statistics of beat k, so the estimates that
  // a beat sees depend on beat order and never on gaps in s_valid.
  reg  [COUNT_W-1:0] beat_count_reg;
  reg  [COUNT_W-1:0] beat_count_next;
  reg  [INDEX_W-1:0] queue_count_reg;
  reg  [INDEX_W-1:0] queue_count_next;

  wire               stat_push = valid_reg[STAT_STAGE];
  wire               update = s_valid && (beat_count_reg == DELAY_COUNT);
  wire [INDEX_W-1:0] stat_index = update ? queue_count_reg - 1'b1 : queue_count_reg;

  always @* begin
    beat_count_next = beat_count_reg;
    if (s_valid && (beat_count_reg != DELAY_COUNT)) begin
      beat_count_next = beat_count_reg + 1'b1;
    end

    queue_count_next = queue_count_reg;
    if (stat_push && !update) begin
      queue_count_next = queue_count_reg + 1'b1;
    end else if (!stat_push && update) begin
      queue_count_next = queue_count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      beat_count_reg  <= {COUNT_W{1'b0}};
      queue_count_reg <= {INDEX_W{1'b0}};
    end else begin
      beat_count_reg  <= beat_count_next;
      queue_count_reg <= queue_count_next;
    end
  end

  // ==========================================================================
  // Target power
  // ==========================================================================
  reg  [19:0] target_square_reg;
  wire [19:0] target_square_next = cond_agc_target * cond_agc_target;

  always @(posedge clk) begin
    if (!aresetn) begin
      target_square_reg <= 20'd0;
    end else begin
      target_square_reg <= target_square_next;
    end
  end

  // ==========================================================================
  // Polarizations
  // ==========================================================================
  genvar pol;

  generate
    for (pol = 0; pol < `PKD_POLS; pol = pol + 1) begin : g_pol
      pkd_input_cond_pol #(
          .SAMPLES    (SAMPLES),
          .QUEUE_DEPTH(QUEUE_DEPTH),
          .INDEX_W    (INDEX_W)
      ) u_pol (
          .clk          (clk),
          .aresetn      (aresetn),
          .s_data       (s_data[pol*IN_POL_W+:IN_POL_W]),
          .enable_dc    (cond_enable[ENABLE_DC]),
          .enable_iq    (cond_enable[ENABLE_IQ]),
          .enable_agc   (cond_enable[ENABLE_AGC]),
          .dc_shift     (cond_dc_shift),
          .iq_shift     (cond_iq_shift),
          .agc_shift    (cond_agc_shift),
          .target_square(target_square_reg),
          .stat_push    (stat_push),
          .stat_index   (stat_index),
          .update       (update),
          .m_data       (m_data[pol*OUT_POL_W+:OUT_POL_W])
      );
    end
  endgenerate

endmodule
