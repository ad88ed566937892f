// ============================================================================
// pkd_kalman.v : windowed pilot Kalman smoother
// ============================================================================
`include "pkd_defines.vh"

module pkd_kalman #(
    // Windows carry pilots only, so the lane count sets no width here.
    /* verilator lint_off UNUSEDPARAM */
    parameter LANES = 16
    /* verilator lint_on UNUSEDPARAM */
) (
    input  wire                    clk,
    input  wire                    aresetn,
    input  wire                    pilot_valid,
    input  wire [`PKD_PHASE_W-1:0] pilot_phase_x,
    input  wire [`PKD_PHASE_W-1:0] pilot_phase_y,
    input  wire [ `PKD_BSEQ_W-1:0] pilot_block_seq,
    input  wire                    pilot_sf,
    input  wire                    pilot_epoch,
    input  wire [  `PKD_GEN_W-1:0] pilot_gen,
    input  wire [  `PKD_CFG_W-1:0] cfg_bank0,
    input  wire [  `PKD_CFG_W-1:0] cfg_bank1,
    input  wire                    commit_start,
    input  wire                    commit_bank,
    input  wire [            23:0] n0_default,
    input  wire                    n0_feedback,
    input  wire                    n0_update,
    input  wire [            23:0] n0_update_value,
    input  wire [ `PKD_BSEQ_W-1:0] n0_update_block,
    input  wire [  `PKD_GEN_W-1:0] n0_update_gen,
    input  wire [  `PKD_GEN_W-1:0] lock_gen,
    output wire                    rec_valid,
    output wire [  `PKD_REC_W-1:0] rec_data,
    output wire                    gains_busy
);

  // ==========================================================================
  // Pilot intake
  // ==========================================================================
  wire         pilot_take = pilot_valid && (pilot_gen == lock_gen);
  wire [  1:0] pilot_slot;
  wire [  2:0] pilot_k;

  // ==========================================================================
  // Gain slots
  // ==========================================================================
  wire [447:0] slot_fwd_gain;
  wire [191:0] slot_back_gain;
  wire [ 11:0] slot_back_on;
  wire [4*`PKD_COEF_W-1:0] slot_coef;
  // The slot write, binding and queue depth are read by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire         slot_write;
  wire [  1:0] slot_write_index;
  wire [  3:0] slot_bound;
  wire [  4:0] pilot_avail;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  3:0] pilots_used;
  wire [  3:0] fwd_used;
  wire [  3:0] bwd_used;
  wire [  3:0] slot_used = pilots_used | fwd_used | bwd_used;

  pkd_kalman_slots u_slots (
      .clk             (clk),
      .aresetn         (aresetn),
      .pilot_take      (pilot_take),
      .pilot_block_seq (pilot_block_seq),
      .pilot_sf        (pilot_sf),
      .pilot_epoch     (pilot_epoch),
      .cfg_bank0       (cfg_bank0),
      .cfg_bank1       (cfg_bank1),
      .commit_start    (commit_start),
      .commit_bank     (commit_bank),
      .n0_default      (n0_default),
      .n0_feedback     (n0_feedback),
      .n0_update       (n0_update),
      .n0_update_value (n0_update_value),
      .n0_update_block (n0_update_block),
      .n0_update_gen   (n0_update_gen),
      .lock_gen        (lock_gen),
      .slot_used       (slot_used),
      .pilot_slot      (pilot_slot),
      .pilot_k         (pilot_k),
      .slot_fwd_gain   (slot_fwd_gain),
      .slot_back_gain  (slot_back_gain),
      .slot_back_on    (slot_back_on),
      .slot_coef       (slot_coef),
      .slot_write      (slot_write),
      .slot_write_index(slot_write_index),
      .slot_bound      (slot_bound),
      .gains_busy      (gains_busy)
  );

  // ==========================================================================
  // Pilot register and launch
  // ==========================================================================
  wire                   win_valid;
  wire [          127:0] win_phase_x;
  wire [          127:0] win_phase_y;
  wire [           15:0] win_first_x;
  wire [           15:0] win_first_y;
  wire [            1:0] win_slot;
  wire [            2:0] win_k;
  wire [`PKD_BSEQ_W-1:0] win_block_seq;
  wire                   win_epoch;
  wire [ `PKD_GEN_W-1:0] win_gen;

  pkd_kalman_pilots u_pilots (
      .clk            (clk),
      .aresetn        (aresetn),
      .pilot_take     (pilot_take),
      .pilot_phase_x  (pilot_phase_x),
      .pilot_phase_y  (pilot_phase_y),
      .pilot_block_seq(pilot_block_seq),
      .pilot_epoch    (pilot_epoch),
      .pilot_slot     (pilot_slot),
      .pilot_k        (pilot_k),
      .lock_gen       (lock_gen),
      .win_valid      (win_valid),
      .win_phase_x    (win_phase_x),
      .win_phase_y    (win_phase_y),
      .win_first_x    (win_first_x),
      .win_first_y    (win_first_y),
      .win_slot       (win_slot),
      .win_k          (win_k),
      .win_block_seq  (win_block_seq),
      .win_epoch      (win_epoch),
      .win_gen        (win_gen),
      .pilot_avail    (pilot_avail),
      .slot_used      (pilots_used)
  );

  // ==========================================================================
  // Forward and backward passes
  // ==========================================================================
  wire [18:0] win_meta = {win_slot, win_k, win_block_seq, win_epoch, win_gen};
  wire        fwd_valid;
  wire [79:0] fwd_mean_x;
  wire [79:0] fwd_mean_y;
  wire [18:0] fwd_meta;

  pkd_kalman_fwd u_fwd (
      .clk          (clk),
      .aresetn      (aresetn),
      .win_valid    (win_valid),
      .win_phase_x  (win_phase_x),
      .win_phase_y  (win_phase_y),
      .win_first_x  (win_first_x),
      .win_first_y  (win_first_y),
      .win_meta     (win_meta),
      .slot_fwd_gain(slot_fwd_gain),
      .fwd_valid    (fwd_valid),
      .fwd_mean_x   (fwd_mean_x),
      .fwd_mean_y   (fwd_mean_y),
      .fwd_meta     (fwd_meta),
      .slot_used    (fwd_used)
  );

  pkd_kalman_bwd u_bwd (
      .clk           (clk),
      .aresetn       (aresetn),
      .fwd_valid     (fwd_valid),
      .fwd_mean_x    (fwd_mean_x),
      .fwd_mean_y    (fwd_mean_y),
      .fwd_meta      (fwd_meta),
      .slot_back_gain(slot_back_gain),
      .slot_back_on  (slot_back_on),
      .slot_coef     (slot_coef),
      .lock_gen      (lock_gen),
      .rec_valid     (rec_valid),
      .rec_data      (rec_data),
      .slot_used     (bwd_used)
  );

endmodule
