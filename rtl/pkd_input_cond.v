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
    output wire [80*LANES-1:0] m_data,
    output wire                agc_settled,
    output wire [         2:0] cond_gear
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

  localparam SETTLE_COUNT_W = 8;
  localparam [SETTLE_COUNT_W-1:0] SETTLED_UPDATES = 128;
  localparam GEAR_W = 3;
  localparam [GEAR_W-1:0] GEAR_TOP = 5;
  localparam GEAR_COUNT_W = 20;
  localparam GEAR_INDEX_W = 5;
  localparam STATUS_DELAY = 14;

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
  // AGC settling and loop gears
  // ==========================================================================
  // The AGC counts as settled after SETTLED_UPDATES updates in a row with
  // every error average in range, and stays so until an average is lost.
  // From then on each gear lasts 2^(s_dc + gear) updates, one time constant
  // of the DC loop at that gear, and every loop steps 2^gear times finer.
  wire [     `PKD_POLS-1:0] pol_in_range;
  wire [     `PKD_POLS-1:0] pol_lost;
  wire                      in_range = &pol_in_range;
  wire                      lost = |pol_lost;

  reg  [SETTLE_COUNT_W-1:0] settle_count_reg;
  reg  [SETTLE_COUNT_W-1:0] settle_count_next;
  reg  [        GEAR_W-1:0] gear_reg;
  reg  [        GEAR_W-1:0] gear_next;
  reg  [  GEAR_COUNT_W-1:0] gear_count_reg;
  reg  [  GEAR_COUNT_W-1:0] gear_count_next;
  reg  [               3:0] gear_shift_reg;

  wire                      settled = (settle_count_reg == SETTLED_UPDATES);
  wire [  GEAR_INDEX_W-1:0] gear_index = {1'b0, gear_shift_reg} + {2'b00, gear_reg};
  wire [  GEAR_COUNT_W-1:0] gear_count_step = gear_count_reg + 1'b1;
  wire [  GEAR_COUNT_W-1:0] gear_length = {{(GEAR_COUNT_W - 1) {1'b0}}, 1'b1} << gear_index;
  wire                      gear_done = (gear_count_step >= gear_length);

  always @* begin
    settle_count_next = settle_count_reg;
    gear_next         = gear_reg;
    gear_count_next   = gear_count_reg;

    if (update) begin
      if (lost) begin
        settle_count_next = {SETTLE_COUNT_W{1'b0}};
      end else if (in_range) begin
        if (!settled) begin
          settle_count_next = settle_count_reg + 1'b1;
        end
      end else if (!settled) begin
        settle_count_next = {SETTLE_COUNT_W{1'b0}};
      end

      if (lost) begin
        gear_next       = {GEAR_W{1'b0}};
        gear_count_next = {GEAR_COUNT_W{1'b0}};
      end else if (settled && (gear_reg != GEAR_TOP)) begin
        if (gear_done) begin
          gear_next       = gear_reg + 1'b1;
          gear_count_next = {GEAR_COUNT_W{1'b0}};
        end else begin
          gear_count_next = gear_count_step;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      settle_count_reg <= {SETTLE_COUNT_W{1'b0}};
      gear_reg         <= {GEAR_W{1'b0}};
      gear_count_reg   <= {GEAR_COUNT_W{1'b0}};
      gear_shift_reg   <= 4'd0;
    end else begin
      settle_count_reg <= settle_count_next;
      gear_reg         <= gear_next;
      gear_count_reg   <= gear_count_next;
      gear_shift_reg   <= cond_dc_shift;
    end
  end

  // Status delayed by the latency from here to the equalizer input, so the
  // sequencer leaves SETTLE as the first beat conditioned after the AGC
  // settled reaches the equalizer.
  reg [GEAR_W:0] status_delay_reg[0:STATUS_DELAY-1];

  integer stage;

  always @(posedge clk) begin
    if (!aresetn) begin
      for (stage = 0; stage < STATUS_DELAY; stage = stage + 1) begin
        status_delay_reg[stage] <= {(GEAR_W + 1) {1'b0}};
      end
    end else begin
      status_delay_reg[0] <= {gear_reg, settled};
      for (stage = 1; stage < STATUS_DELAY; stage = stage + 1) begin
        status_delay_reg[stage] <= status_delay_reg[stage-1];
      end
    end
  end

  assign agc_settled = status_delay_reg[STATUS_DELAY-1][0];
  assign cond_gear   = status_delay_reg[STATUS_DELAY-1][GEAR_W:1];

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
          .clk           (clk),
          .aresetn       (aresetn),
          .s_data        (s_data[pol*IN_POL_W+:IN_POL_W]),
          .enable_dc     (cond_enable[ENABLE_DC]),
          .enable_iq     (cond_enable[ENABLE_IQ]),
          .enable_agc    (cond_enable[ENABLE_AGC]),
          .dc_shift      (cond_dc_shift),
          .iq_shift      (cond_iq_shift),
          .agc_shift     (cond_agc_shift),
          .target_square (target_square_reg),
          .gear_next     (gear_next),
          .stat_push     (stat_push),
          .stat_index    (stat_index),
          .update        (update),
          .error_in_range(pol_in_range[pol]),
          .error_lost    (pol_lost[pol]),
          .m_data        (m_data[pol*OUT_POL_W+:OUT_POL_W])
      );
    end
  endgenerate

endmodule
