// ============================================================================
// pkd_frame_sync.v : frame sync, swap and conjugation fix, frame tags
// ============================================================================
`include "pkd_defines.vh"
`include "pkd_training.vh"

module pkd_frame_sync #(
    parameter LANES = 16
) (
    input  wire                                      clk,
    input  wire                                      aresetn,
    input  wire                                      s_valid,
    // Below 16 lanes the upper mask bits and lane index bits are zero.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                `PKD_MAX_LANES-1:0] s_lane_valid,
    input  wire [                   `PKD_LANE_W-1:0] s_head_lane,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`PKD_POLS*LANES*`PKD_SYM_CPX_W-1:0] s_data,
    input  wire [                    `PKD_CFG_W-1:0] cfg_bank0,
    input  wire [                    `PKD_CFG_W-1:0] cfg_bank1,
    // Frame sync keeps its own epoch bit, which matches active_epoch outside
    // the cycle of a flip.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                                      active_epoch,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                      commit_pending,
    input  wire                                      sync_enable,
    input  wire [                              15:0] sync_threshold,
    input  wire [                               4:0] sync_confirm,
    input  wire [                               3:0] sync_miss_limit,
    output wire                                      epoch_flip,
    output wire                                      m_valid,
    output wire [`PKD_POLS*LANES*`PKD_SYM_CPX_W-1:0] m_data,
    output wire [                    `PKD_TAG_W-1:0] m_tag,
    output wire [                               1:0] sync_state,
    output wire [                               1:0] sync_hypothesis,
    output wire [                               3:0] sync_xy_offset,
    output wire                                      sync_lof,
    output wire [                    `PKD_GEN_W-1:0] lock_gen,
    output wire                                      sync_same_training
);

  // ==========================================================================
  // Widths and training constants
  // ==========================================================================
  localparam POS_W = $clog2(LANES);
  localparam COUNT_W = POS_W + 1;
  localparam SYM_COUNT_W = 20;
  localparam ROW_W = SYM_COUNT_W - POS_W;
  localparam BEAT_W = `PKD_POLS * LANES * `PKD_SYM_CPX_W;
  localparam CODES_W = 2 * `PKD_TRAIN_LEN;

  // These functions only build constant tables at elaboration, so
  // their bodies are left out of line and branch coverage.
  /* verilator coverage_off */
  function [1:0] quadrant;
    input [1:0] code;
    begin
      case (code)
        2'b11:   quadrant = 2'd0;
        2'b10:   quadrant = 2'd1;
        2'b00:   quadrant = 2'd2;
        default: quadrant = 2'd3;
      endcase
    end
  endfunction

  // Reference step k is the quadrant of symbol k less that of symbol k - 1.
  function [CODES_W-1:0] training_steps;
    input [CODES_W-1:0] codes;
    integer index;
    begin
      training_steps = {CODES_W{1'b0}};
      for (index = 1; index < `PKD_TRAIN_LEN; index = index + 1) begin
        training_steps[2*index+:2] = quadrant(codes[2*index+:2]) - quadrant(codes[2*index-2+:2]);
      end
    end
  endfunction
  /* verilator coverage_on */

  localparam [CODES_W-1:0] CODES_X = `PKD_TRAIN_CODES_X;
  localparam [CODES_W-1:0] CODES_Y = `PKD_TRAIN_CODES_Y;
  localparam [CODES_W-1:0] STEPS_X = training_steps(CODES_X);
  localparam [CODES_W-1:0] STEPS_Y = training_steps(CODES_Y);

  function [COUNT_W-1:0] count_lanes;
    input [LANES-1:0] mask;
    integer lane;
    begin
      count_lanes = {COUNT_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        count_lanes = count_lanes + {{(COUNT_W - 1) {1'b0}}, mask[lane]};
      end
    end
  endfunction

  // ==========================================================================
  // Stage 1: input register and symbol count
  // ==========================================================================
  reg                    valid_reg;
  reg  [      LANES-1:0] lanes_reg;
  reg  [      POS_W-1:0] head_reg;
  reg  [    COUNT_W-1:0] count_reg;
  reg  [SYM_COUNT_W-1:0] symbol_reg;
  reg  [     BEAT_W-1:0] data_reg;
  reg  [SYM_COUNT_W-1:0] next_symbol_reg;

  wire [    COUNT_W-1:0] count_in = count_lanes(s_lane_valid[LANES-1:0]);

  always @(posedge clk) begin
    if (!aresetn) begin
      valid_reg       <= 1'b0;
      next_symbol_reg <= {SYM_COUNT_W{1'b0}};
    end else begin
      valid_reg <= s_valid;
      if (s_valid) begin
        next_symbol_reg <= next_symbol_reg + {{(SYM_COUNT_W - COUNT_W) {1'b0}}, count_in};
      end
    end
  end

  always @(posedge clk) begin
    lanes_reg  <= s_lane_valid[LANES-1:0];
    head_reg   <= s_head_lane[POS_W-1:0];
    count_reg  <= count_in;
    symbol_reg <= next_symbol_reg;
    data_reg   <= s_data;
  end

  // ==========================================================================
  // Correlator, lock control and tag path
  // ==========================================================================
  wire                          row_valid;
  wire [             ROW_W-1:0] row_index;
  wire [`PKD_POLS*LANES*14-1:0] row_coarse;
  wire                          pass_valid;
  wire [             ROW_W-1:0] pass_row;
  wire [           8*LANES-1:0] pass_bits;

  // Both outputs passing for one training sequence, plain or conjugated, in
  // one correlator row
  localparam PASS_GROUP_W = 2 * LANES;

  wire x_on_x = |pass_bits[(0*2+0)*PASS_GROUP_W+:PASS_GROUP_W];
  wire x_on_y = |pass_bits[(0*2+1)*PASS_GROUP_W+:PASS_GROUP_W];
  wire y_on_x = |pass_bits[(1*2+0)*PASS_GROUP_W+:PASS_GROUP_W];
  wire y_on_y = |pass_bits[(1*2+1)*PASS_GROUP_W+:PASS_GROUP_W];
  reg  same_training_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      same_training_reg <= 1'b0;
    end else begin
      same_training_reg <= pass_valid && ((x_on_x && y_on_x) || (x_on_y && y_on_y));
    end
  end

  assign sync_same_training = same_training_reg;
  wire                          arm_valid;
  wire [       SYM_COUNT_W-1:0] arm_symbol;
  wire                          expect_valid;
  wire [       SYM_COUNT_W-1:0] expect_symbol;
  wire                          flip_unlocked;
  wire [       SYM_COUNT_W-1:0] flip_symbol;
  wire [                   8:0] pilot_spacing;
  wire [       SYM_COUNT_W-1:0] first_pilot_offset;
  wire [       SYM_COUNT_W-1:0] cutoff_offset;
  wire [       SYM_COUNT_W-1:0] lock_offset;

  pkd_sync_corr #(
      .LANES      (LANES),
      .SYM_COUNT_W(SYM_COUNT_W),
      .STEPS_X    (STEPS_X),
      .STEPS_Y    (STEPS_Y)
  ) u_corr (
      .clk            (clk),
      .aresetn        (aresetn),
      .beat_valid     (valid_reg),
      .beat_lane_valid(lanes_reg),
      .beat_head      (head_reg),
      .beat_symbol    (symbol_reg),
      .beat_data      (data_reg),
      .sync_threshold (sync_threshold),
      .row_valid      (row_valid),
      .row_index      (row_index),
      .row_coarse     (row_coarse),
      .pass_valid     (pass_valid),
      .pass_row       (pass_row),
      .pass_bits      (pass_bits)
  );

  pkd_sync_ctrl #(
      .LANES      (LANES),
      .SYM_COUNT_W(SYM_COUNT_W)
  ) u_ctrl (
      .clk               (clk),
      .aresetn           (aresetn),
      .pass_valid        (pass_valid),
      .pass_row          (pass_row),
      .pass_bits         (pass_bits),
      .row_valid         (row_valid),
      .row_index         (row_index),
      .row_coarse        (row_coarse),
      .sync_enable       (sync_enable),
      .sync_threshold    (sync_threshold),
      .sync_confirm      (sync_confirm),
      .sync_miss_limit   (sync_miss_limit),
      .pilot_spacing     (pilot_spacing),
      .first_pilot_offset(first_pilot_offset),
      .cutoff_offset     (cutoff_offset),
      .lock_offset       (lock_offset),
      .flip_unlocked     (flip_unlocked),
      .flip_symbol       (flip_symbol),
      .expect_valid      (expect_valid),
      .expect_symbol     (expect_symbol),
      .sync_state        (sync_state),
      .sync_hypothesis   (sync_hypothesis),
      .sync_xy_offset    (sync_xy_offset),
      .sync_lof          (sync_lof),
      .lock_gen          (lock_gen),
      .arm_valid         (arm_valid),
      .arm_symbol        (arm_symbol)
  );

  pkd_sync_tag #(
      .LANES      (LANES),
      .SYM_COUNT_W(SYM_COUNT_W),
      .CODES_X    (CODES_X),
      .CODES_Y    (CODES_Y)
  ) u_tag (
      .clk               (clk),
      .aresetn           (aresetn),
      .beat_valid        (valid_reg),
      .beat_lane_valid   (lanes_reg),
      .beat_head         (head_reg),
      .beat_count        (count_reg),
      .beat_symbol       (symbol_reg),
      .beat_data         (data_reg),
      .cfg_bank0         (cfg_bank0),
      .cfg_bank1         (cfg_bank1),
      .commit_pending    (commit_pending),
      .sync_state        (sync_state),
      .sync_hypothesis   (sync_hypothesis),
      .lock_gen          (lock_gen),
      .arm_valid         (arm_valid),
      .arm_symbol        (arm_symbol),
      .m_valid           (m_valid),
      .m_data            (m_data),
      .m_tag             (m_tag),
      .epoch_flip        (epoch_flip),
      .expect_valid      (expect_valid),
      .expect_symbol     (expect_symbol),
      .flip_unlocked     (flip_unlocked),
      .flip_symbol       (flip_symbol),
      .pilot_spacing     (pilot_spacing),
      .first_pilot_offset(first_pilot_offset),
      .cutoff_offset     (cutoff_offset),
      .lock_offset       (lock_offset)
  );

endmodule
