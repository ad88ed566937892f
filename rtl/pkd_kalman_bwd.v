// ============================================================================
// pkd_kalman_bwd.v : backward smoothing pipeline and record assembly
// ============================================================================
`include "pkd_defines.vh"

module pkd_kalman_bwd (
    input  wire                  clk,
    input  wire                  aresetn,
    input  wire                  fwd_valid,
    input  wire [          79:0] fwd_mean_x,
    input  wire [          79:0] fwd_mean_y,
    input  wire [          18:0] fwd_meta,
    input  wire [         191:0] slot_back_gain,
    input  wire [          11:0] slot_back_on,
    input  wire [4*`PKD_COEF_W-1:0] slot_coef,
    input  wire [`PKD_GEN_W-1:0] lock_gen,
    output wire                  rec_valid,
    output wire [`PKD_REC_W-1:0] rec_data,
    output wire [           3:0] slot_used
);

  // ==========================================================================
  // Sizes and meta fields
  // ==========================================================================
  localparam PHASE_W = `PKD_PHASE_W;
  localparam GAIN_W = 16;
  localparam PROD_W = PHASE_W + GAIN_W + 1;
  localparam STEPS = 3;
  localparam SAVED = 5;
  localparam META_W = 19;
  localparam SLOTS = 4;
  localparam SLOT_W = 2;
  localparam VAL_W = 24;
  localparam COEF_W = `PKD_COEF_W;
  localparam V2_W = `PKD_REC_V2_W;
  localparam LLR_W = `PKD_REC_LLR_W;
  localparam SLOT_LSB = 17;
  localparam K_LSB = 14;
  localparam K_W = 3;
  localparam SEQ_LSB = 4;
  localparam EPOCH_BIT = 3;
  localparam GEN_LSB = 0;
  localparam [GAIN_W-1:0] HALF = 16'h8000;

  // ==========================================================================
  // Stage chain, index 0 is the forward result
  // ==========================================================================
  // Saved entry e holds the forward mean at window position e + 4.
  wire [          STEPS:0] chain_valid;
  wire [PHASE_W*SAVED-1:0] chain_saved_x                                         [0:STEPS];
  wire [PHASE_W*SAVED-1:0] chain_saved_y                                         [0:STEPS];
  wire [      PHASE_W-1:0] chain_smooth_x                                        [0:STEPS];
  wire [      PHASE_W-1:0] chain_smooth_y                                        [0:STEPS];
  wire [      PHASE_W-1:0] chain_anchor_x                                        [0:STEPS];
  wire [      PHASE_W-1:0] chain_anchor_y                                        [0:STEPS];
  wire [       META_W-1:0] chain_meta                                            [0:STEPS];
  wire [2*STEPS*SLOTS-1:0] stage_used;

  // mean at pilot K, saved at window position 8 - K
  wire [          K_W-1:0] fwd_k = fwd_meta[K_LSB+:K_W];
  wire [              2:0] anchor_entry = 3'd4 - fwd_k;
  wire [    8*PHASE_W-1:0] anchor_table_x = {{(3 * PHASE_W) {1'b0}}, fwd_mean_x};
  wire [    8*PHASE_W-1:0] anchor_table_y = {{(3 * PHASE_W) {1'b0}}, fwd_mean_y};

  assign chain_valid[0] = fwd_valid;
  assign chain_saved_x[0] = fwd_mean_x;
  assign chain_saved_y[0] = fwd_mean_y;
  assign chain_smooth_x[0] = fwd_mean_x[4*PHASE_W+:PHASE_W];
  assign chain_smooth_y[0] = fwd_mean_y[4*PHASE_W+:PHASE_W];
  assign chain_anchor_x[0] = anchor_table_x[anchor_entry*PHASE_W+:PHASE_W];
  assign chain_anchor_y[0] = anchor_table_y[anchor_entry*PHASE_W+:PHASE_W];
  assign chain_meta[0] = fwd_meta;

  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_step
      localparam POSITION = 7 - step;
      localparam ENTRY = POSITION - 4;
      localparam GAIN_INDEX = POSITION - 5;

      // ----------------------------------------------------------------------
      // Innovation and gain
      // ----------------------------------------------------------------------
      reg                      innovation_valid_reg;
      reg  [PHASE_W*SAVED-1:0] innovation_saved_x_reg;
      reg  [PHASE_W*SAVED-1:0] innovation_saved_y_reg;
      reg  [      PHASE_W-1:0] innovation_smooth_x_reg;
      reg  [      PHASE_W-1:0] innovation_smooth_y_reg;
      reg  [      PHASE_W-1:0] innovation_anchor_x_reg;
      reg  [      PHASE_W-1:0] innovation_anchor_y_reg;
      reg  [       META_W-1:0] innovation_meta_reg;
      reg  [      PHASE_W-1:0] innovation_x_reg;
      reg  [      PHASE_W-1:0] innovation_y_reg;
      reg  [       GAIN_W-1:0] gain_reg;
      reg                      gain_on_reg;

      wire [       SLOT_W-1:0] slot = chain_meta[step][SLOT_LSB+:SLOT_W];
      wire [      PHASE_W-1:0] forward_x = chain_saved_x[step][ENTRY*PHASE_W+:PHASE_W];
      wire [      PHASE_W-1:0] forward_y = chain_saved_y[step][ENTRY*PHASE_W+:PHASE_W];

      always @(posedge clk) begin
        if (!aresetn) begin
          innovation_valid_reg <= 1'b0;
        end else begin
          innovation_valid_reg <= chain_valid[step];
        end
      end

      always @(posedge clk) begin
        innovation_saved_x_reg <= chain_saved_x[step];
        innovation_saved_y_reg <= chain_saved_y[step];
        innovation_smooth_x_reg <= chain_smooth_x[step];
        innovation_smooth_y_reg <= chain_smooth_y[step];
        innovation_anchor_x_reg <= chain_anchor_x[step];
        innovation_anchor_y_reg <= chain_anchor_y[step];
        innovation_meta_reg <= chain_meta[step];
        innovation_x_reg <= chain_smooth_x[step] - forward_x;
        innovation_y_reg <= chain_smooth_y[step] - forward_y;
        gain_reg <= slot_back_gain[(slot*STEPS+GAIN_INDEX)*GAIN_W+:GAIN_W];
        gain_on_reg <= slot_back_on[slot*STEPS+GAIN_INDEX];
      end

      // ----------------------------------------------------------------------
      // Smoothed mean
      // ----------------------------------------------------------------------
      reg                             update_valid_reg;
      reg         [PHASE_W*SAVED-1:0] update_saved_x_reg;
      reg         [PHASE_W*SAVED-1:0] update_saved_y_reg;
      reg         [      PHASE_W-1:0] update_smooth_x_reg;
      reg         [      PHASE_W-1:0] update_smooth_y_reg;
      reg         [      PHASE_W-1:0] update_anchor_x_reg;
      reg         [      PHASE_W-1:0] update_anchor_y_reg;
      reg         [       META_W-1:0] update_meta_reg;

      wire        [      PHASE_W-1:0] base_x = innovation_saved_x_reg[ENTRY*PHASE_W+:PHASE_W];
      wire        [      PHASE_W-1:0] base_y = innovation_saved_y_reg[ENTRY*PHASE_W+:PHASE_W];
      wire signed [         GAIN_W:0] gain_signed = {1'b0, gain_reg};
      wire signed [       PROD_W-1:0] product_x = gain_signed * $signed(innovation_x_reg);
      wire signed [       PROD_W-1:0] product_y = gain_signed * $signed(innovation_y_reg);
      // The mean wraps modulo 2^16, so the top bit and the rounded bits fall away.
      /* verilator lint_off UNUSEDSIGNAL */
      wire        [       PROD_W-1:0] sum_x = product_x + {1'b0, base_x, HALF};
      wire        [       PROD_W-1:0] sum_y = product_y + {1'b0, base_y, HALF};
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (!aresetn) begin
          update_valid_reg <= 1'b0;
        end else begin
          update_valid_reg <= innovation_valid_reg;
        end
      end

      // a step outside the window passes the smoothed mean through
      always @(posedge clk) begin
        update_saved_x_reg <= innovation_saved_x_reg;
        update_saved_y_reg <= innovation_saved_y_reg;
        update_smooth_x_reg <= gain_on_reg ? sum_x[GAIN_W+:PHASE_W] : innovation_smooth_x_reg;
        update_smooth_y_reg <= gain_on_reg ? sum_y[GAIN_W+:PHASE_W] : innovation_smooth_y_reg;
        update_anchor_x_reg <= innovation_anchor_x_reg;
        update_anchor_y_reg <= innovation_anchor_y_reg;
        update_meta_reg <= innovation_meta_reg;
      end

      assign chain_valid[step+1] = update_valid_reg;
      assign chain_saved_x[step+1] = update_saved_x_reg;
      assign chain_saved_y[step+1] = update_saved_y_reg;
      assign chain_smooth_x[step+1] = update_smooth_x_reg;
      assign chain_smooth_y[step+1] = update_smooth_y_reg;
      assign chain_anchor_x[step+1] = update_anchor_x_reg;
      assign chain_anchor_y[step+1] = update_anchor_y_reg;
      assign chain_meta[step+1] = update_meta_reg;

      assign stage_used[(2*step)*SLOTS+:SLOTS] = innovation_valid_reg ?
          (4'b0001 << innovation_meta_reg[SLOT_LSB+:SLOT_W]) : 4'b0000;
      assign stage_used[(2*step+1)*SLOTS+:SLOTS] = update_valid_reg ?
          (4'b0001 << update_meta_reg[SLOT_LSB+:SLOT_W]) : 4'b0000;
    end
  endgenerate

  // ==========================================================================
  // Record
  // ==========================================================================
  wire [    META_W-1:0] end_meta = chain_meta[STEPS];
  wire [    SLOT_W-1:0] end_slot = end_meta[SLOT_LSB+:SLOT_W];
  wire [`PKD_GEN_W-1:0] end_gen = end_meta[GEN_LSB+:`PKD_GEN_W];
  wire [    COEF_W-1:0] end_coef = slot_coef[end_slot*COEF_W+:COEF_W];

  reg                   rec_valid_reg;
  reg  [`PKD_REC_W-1:0] rec_data_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      rec_valid_reg <= 1'b0;
    end else begin
      rec_valid_reg <= chain_valid[STEPS] && (end_gen == lock_gen);
    end
  end

  always @(posedge clk) begin
    rec_data_reg[`PKD_REC_BLOCK_SEQ] <= end_meta[SEQ_LSB+:`PKD_BSEQ_W];
    rec_data_reg[`PKD_REC_GEN] <= end_gen;
    rec_data_reg[`PKD_REC_EPOCH] <= end_meta[EPOCH_BIT];
    rec_data_reg[`PKD_REC_MEAN_X] <= chain_anchor_x[STEPS];
    rec_data_reg[`PKD_REC_DELTA_X] <= chain_smooth_x[STEPS] - chain_anchor_x[STEPS];
    rec_data_reg[`PKD_REC_MEAN_Y] <= chain_anchor_y[STEPS];
    rec_data_reg[`PKD_REC_DELTA_Y] <= chain_smooth_y[STEPS] - chain_anchor_y[STEPS];
    rec_data_reg[`PKD_REC_J0] <= end_coef[0*VAL_W+:VAL_W];
    rec_data_reg[`PKD_REC_J1] <= end_coef[1*VAL_W+:VAL_W];
    rec_data_reg[`PKD_REC_V0] <= end_coef[2*VAL_W+:VAL_W];
    rec_data_reg[`PKD_REC_V1] <= end_coef[3*VAL_W+:VAL_W];
    rec_data_reg[`PKD_REC_V2] <= end_coef[4*VAL_W+:V2_W];
    rec_data_reg[`PKD_REC_LLR_SCALE] <= end_coef[4*VAL_W+V2_W+:LLR_W];
  end

  // ==========================================================================
  // Slots held by the pipeline
  // ==========================================================================
  reg [SLOTS-1:0] used_mask;
  integer stage;

  always @* begin
    used_mask = {SLOTS{1'b0}};
    for (stage = 0; stage < 2 * STEPS; stage = stage + 1) begin
      used_mask = used_mask | stage_used[stage*SLOTS+:SLOTS];
    end
  end

  // A change of lock_gen in the record's own cycle also drops it.
  assign rec_valid = rec_valid_reg && (rec_data_reg[`PKD_REC_GEN] == lock_gen);
  assign rec_data  = rec_data_reg;
  assign slot_used = used_mask;

endmodule
