// ============================================================================
// pkd_kalman_fwd.v : forward Kalman filter pipeline over a window
// ============================================================================
`include "pkd_defines.vh"

module pkd_kalman_fwd (
    input  wire         clk,
    input  wire         aresetn,
    input  wire         win_valid,
    input  wire [127:0] win_phase_x,
    input  wire [127:0] win_phase_y,
    input  wire [ 15:0] win_first_x,
    input  wire [ 15:0] win_first_y,
    input  wire [ 18:0] win_meta,
    input  wire [447:0] slot_fwd_gain,
    output wire         fwd_valid,
    output wire [ 79:0] fwd_mean_x,
    output wire [ 79:0] fwd_mean_y,
    output wire [ 18:0] fwd_meta,
    output wire [  3:0] slot_used
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam PHASE_W = `PKD_PHASE_W;
  localparam GAIN_W = 16;
  localparam PROD_W = PHASE_W + GAIN_W + 1;
  localparam POSITIONS = 8;
  localparam STEPS = POSITIONS - 1;
  localparam SAVED = 5;
  localparam FIRST_SAVED = 4;
  localparam META_W = 19;
  localparam SLOTS = 4;
  localparam SLOT_W = 2;
  localparam SLOT_LSB = META_W - SLOT_W;
  localparam K_LSB = 14;
  localparam K_W = 3;
  localparam SLOT_GAINS_W = STEPS * GAIN_W;
  localparam [GAIN_W-1:0] HALF = 16'h8000;

  // ==========================================================================
  // Stage chain, index 0 is the window
  // ==========================================================================
  wire [              STEPS:0] chain_valid;
  wire [PHASE_W*POSITIONS-1:0] chain_phase_x[0:STEPS];
  wire [PHASE_W*POSITIONS-1:0] chain_phase_y[0:STEPS];
  wire [          PHASE_W-1:0] chain_mean_x [0:STEPS];
  wire [          PHASE_W-1:0] chain_mean_y [0:STEPS];
  wire [    PHASE_W*SAVED-1:0] chain_saved_x[0:STEPS];
  wire [    PHASE_W*SAVED-1:0] chain_saved_y[0:STEPS];
  wire [           META_W-1:0] chain_meta   [0:STEPS];
  wire [    2*STEPS*SLOTS-1:0] stage_used;

  assign chain_valid[0] = win_valid;
  assign chain_phase_x[0] = win_phase_x;
  assign chain_phase_y[0] = win_phase_y;
  assign chain_mean_x[0] = win_first_x;
  assign chain_mean_y[0] = win_first_y;
  assign chain_saved_x[0] = {(PHASE_W * SAVED) {1'b0}};
  assign chain_saved_y[0] = {(PHASE_W * SAVED) {1'b0}};
  assign chain_meta[0] = win_meta;

  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_step
      // position of the pilot that this step takes, counted from 1
      localparam POSITION = step + 2;
      localparam [K_W:0] SPAN_NEEDED = POSITIONS - POSITION + 2;

      // ----------------------------------------------------------------------
      // Innovation and gain
      // ----------------------------------------------------------------------
      reg                          innovation_valid_reg;
      reg  [PHASE_W*POSITIONS-1:0] innovation_phase_x_reg;
      reg  [PHASE_W*POSITIONS-1:0] innovation_phase_y_reg;
      reg  [          PHASE_W-1:0] innovation_mean_x_reg;
      reg  [          PHASE_W-1:0] innovation_mean_y_reg;
      reg  [    PHASE_W*SAVED-1:0] innovation_saved_x_reg;
      reg  [    PHASE_W*SAVED-1:0] innovation_saved_y_reg;
      reg  [           META_W-1:0] innovation_meta_reg;
      reg  [          PHASE_W-1:0] innovation_x_reg;
      reg  [          PHASE_W-1:0] innovation_y_reg;
      reg  [           GAIN_W-1:0] gain_reg;

      wire [           SLOT_W-1:0] slot = chain_meta[step][SLOT_LSB+:SLOT_W];
      wire [              K_W-1:0] window_k = chain_meta[step][K_LSB+:K_W];
      wire [          PHASE_W-1:0] taken_x = chain_phase_x[step][(POSITION-1)*PHASE_W+:PHASE_W];
      wire [          PHASE_W-1:0] taken_y = chain_phase_y[step][(POSITION-1)*PHASE_W+:PHASE_W];

      // Positions before p1 may never have been written. Their innovation is
      // forced to zero, because a zero gain alone would still pass an unknown
      // phase into the mean in four-state simulation.
      wire                         in_window = ({window_k, 1'b0} >= SPAN_NEEDED);

      always @(posedge clk) begin
        if (!aresetn) begin
          innovation_valid_reg <= 1'b0;
        end else begin
          innovation_valid_reg <= chain_valid[step];
        end
      end

      always @(posedge clk) begin
        innovation_phase_x_reg <= chain_phase_x[step];
        innovation_phase_y_reg <= chain_phase_y[step];
        innovation_mean_x_reg <= chain_mean_x[step];
        innovation_mean_y_reg <= chain_mean_y[step];
        innovation_saved_x_reg <= chain_saved_x[step];
        innovation_saved_y_reg <= chain_saved_y[step];
        innovation_meta_reg <= chain_meta[step];
        innovation_x_reg <= in_window ? taken_x - chain_mean_x[step] : {PHASE_W{1'b0}};
        innovation_y_reg <= in_window ? taken_y - chain_mean_y[step] : {PHASE_W{1'b0}};
        gain_reg <= slot_fwd_gain[slot*SLOT_GAINS_W+step*GAIN_W+:GAIN_W];
      end

      // ----------------------------------------------------------------------
      // Mean update
      // ----------------------------------------------------------------------
      reg                                 update_valid_reg;
      reg         [PHASE_W*POSITIONS-1:0] update_phase_x_reg;
      reg         [PHASE_W*POSITIONS-1:0] update_phase_y_reg;
      reg         [          PHASE_W-1:0] update_mean_x_reg;
      reg         [          PHASE_W-1:0] update_mean_y_reg;
      reg         [    PHASE_W*SAVED-1:0] update_saved_x_reg;
      reg         [    PHASE_W*SAVED-1:0] update_saved_y_reg;
      reg         [           META_W-1:0] update_meta_reg;

      wire signed [             GAIN_W:0] gain_signed = {1'b0, gain_reg};
      wire signed [           PROD_W-1:0] product_x = gain_signed * $signed(innovation_x_reg);
      wire signed [           PROD_W-1:0] product_y = gain_signed * $signed(innovation_y_reg);
      // The mean wraps modulo 2^16, so the top bit and the rounded bits fall away.
      /* verilator lint_off UNUSEDSIGNAL */
      wire        [           PROD_W-1:0] sum_x = product_x + {1'b0, innovation_mean_x_reg, HALF};
      wire        [           PROD_W-1:0] sum_y = product_y + {1'b0, innovation_mean_y_reg, HALF};
      /* verilator lint_on UNUSEDSIGNAL */
      wire        [          PHASE_W-1:0] mean_x = sum_x[GAIN_W+:PHASE_W];
      wire        [          PHASE_W-1:0] mean_y = sum_y[GAIN_W+:PHASE_W];

      always @(posedge clk) begin
        if (!aresetn) begin
          update_valid_reg <= 1'b0;
        end else begin
          update_valid_reg <= innovation_valid_reg;
        end
      end

      always @(posedge clk) begin
        update_phase_x_reg <= innovation_phase_x_reg;
        update_phase_y_reg <= innovation_phase_y_reg;
        update_mean_x_reg <= mean_x;
        update_mean_y_reg <= mean_y;
        update_meta_reg <= innovation_meta_reg;
      end

      // means at positions 4 to 8 are kept for the backward pass
      if (POSITION >= FIRST_SAVED) begin : g_save
        localparam ENTRY = POSITION - FIRST_SAVED;
        always @(posedge clk) begin
          update_saved_x_reg <= innovation_saved_x_reg;
          update_saved_y_reg <= innovation_saved_y_reg;
          update_saved_x_reg[ENTRY*PHASE_W+:PHASE_W] <= mean_x;
          update_saved_y_reg[ENTRY*PHASE_W+:PHASE_W] <= mean_y;
        end
      end else begin : g_pass
        always @(posedge clk) begin
          update_saved_x_reg <= innovation_saved_x_reg;
          update_saved_y_reg <= innovation_saved_y_reg;
        end
      end

      assign chain_valid[step+1] = update_valid_reg;
      assign chain_phase_x[step+1] = update_phase_x_reg;
      assign chain_phase_y[step+1] = update_phase_y_reg;
      assign chain_mean_x[step+1] = update_mean_x_reg;
      assign chain_mean_y[step+1] = update_mean_y_reg;
      assign chain_saved_x[step+1] = update_saved_x_reg;
      assign chain_saved_y[step+1] = update_saved_y_reg;
      assign chain_meta[step+1] = update_meta_reg;

      assign stage_used[(2*step)*SLOTS+:SLOTS] = innovation_valid_reg ?
          (4'b0001 << innovation_meta_reg[SLOT_LSB+:SLOT_W]) : 4'b0000;
      assign stage_used[(2*step+1)*SLOTS+:SLOTS] = update_valid_reg ?
          (4'b0001 << update_meta_reg[SLOT_LSB+:SLOT_W]) : 4'b0000;
    end
  endgenerate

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

  assign fwd_valid  = chain_valid[STEPS];
  assign fwd_mean_x = chain_saved_x[STEPS];
  assign fwd_mean_y = chain_saved_y[STEPS];
  assign fwd_meta   = chain_meta[STEPS];
  assign slot_used  = used_mask;

endmodule
