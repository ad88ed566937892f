// ============================================================================
// pkd_kalman_chk.sv : Kalman smoother record, slot and queue checks
// ============================================================================
`include "pkd_defines.vh"

module pkd_kalman_chk (
    input logic                  clk,
    input logic                  aresetn,
    input logic                  pilot_take,
    input logic                  pilot_epoch,
    input logic                  commit_start,
    input logic [`PKD_GEN_W-1:0] lock_gen,
    input logic                  rec_valid,
    input logic [`PKD_REC_W-1:0] rec_data,
    input logic                  gains_busy,
    input logic                  slot_write,
    input logic [           1:0] slot_write_index,
    input logic [           3:0] slot_bound,
    input logic [           3:0] slot_used,
    input logic [           1:0] bank_bound,
    input logic                  job_n0,
    input logic [           4:0] pilot_avail,
    input logic                  win_valid,
    input logic [           2:0] win_k
);

  // ==========================================================================
  // Limits
  // ==========================================================================
  localparam logic [4:0] AVAIL_MAX = 5'd5;
  localparam logic [2:0] K_MAX = 3'd4;
  localparam int GAIN_CYCLES = 250;

  // ==========================================================================
  // Record order
  // ==========================================================================
  logic [`PKD_BSEQ_W-1:0] rec_seq;
  logic [ `PKD_GEN_W-1:0] rec_gen;
  logic [`PKD_BSEQ_W-1:0] last_seq_reg;
  logic [ `PKD_GEN_W-1:0] last_gen_reg;
  logic                   last_valid_reg;

  assign rec_seq = rec_data[`PKD_REC_BLOCK_SEQ];
  assign rec_gen = rec_data[`PKD_REC_GEN];

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      last_valid_reg <= 1'b0;
      last_seq_reg   <= '0;
      last_gen_reg   <= '0;
    end else if (rec_valid) begin
      last_valid_reg <= 1'b1;
      last_seq_reg   <= rec_seq;
      last_gen_reg   <= rec_gen;
    end
  end

  // one record per block, in block order, within a generation
  a_record_order :
  assert property (@(posedge clk) disable iff (!aresetn)
      rec_valid && last_valid_reg && rec_gen == last_gen_reg |->
      rec_seq == last_seq_reg + 1'b1);

  a_record_generation :
  assert property (@(posedge clk) disable iff (!aresetn) rec_valid |-> rec_gen == lock_gen);

  a_record_known :
  assert property (@(posedge clk) disable iff (!aresetn) !$isunknown(
      rec_valid
  ) && (rec_valid -> !$isunknown(
      rec_data
  )));

  // ==========================================================================
  // Gain slots
  // ==========================================================================
  a_slot_write_free :
  assert property (@(posedge clk) disable iff (!aresetn)
      slot_write |-> !slot_bound[slot_write_index] && !slot_used[slot_write_index]);

  a_pilot_bank_bound :
  assert property (@(posedge clk) disable iff (!aresetn) pilot_take |-> bank_bound[pilot_epoch]);

  a_commit_in_time :
  assert property (@(posedge clk) disable iff (!aresetn)
      commit_start |-> ##[1:GAIN_CYCLES] (slot_write && !job_n0));

  a_busy_known :
  assert property (@(posedge clk) disable iff (!aresetn) !$isunknown(gains_busy));

  // ==========================================================================
  // Pilot register and launch
  // ==========================================================================
  // A head block waits only while fewer than K + 1 pilots are at or after it,
  // so with one launch and at most one pilot per cycle no more than 5 wait.
  a_pilot_room :
  assert property (@(posedge clk) disable iff (!aresetn) pilot_avail <= AVAIL_MAX);

  a_window_k :
  assert property (@(posedge clk) disable iff (!aresetn)
      win_valid |-> win_k >= 3'd1 && win_k <= K_MAX);

  // ==========================================================================
  // Coverage
  // ==========================================================================
  c_record_wrap :
  cover property (@(posedge clk) disable iff (!aresetn)
      rec_valid && last_valid_reg && rec_seq == '0 && rec_gen == last_gen_reg);

  c_queue_full :
  cover property (@(posedge clk) disable iff (!aresetn) pilot_avail == AVAIL_MAX);

endmodule

bind pkd_kalman pkd_kalman_chk u_pkd_kalman_chk (
    .clk             (clk),
    .aresetn         (aresetn),
    .pilot_take      (pilot_take),
    .pilot_epoch     (pilot_epoch),
    .commit_start    (commit_start),
    .lock_gen        (lock_gen),
    .rec_valid       (rec_valid),
    .rec_data        (rec_data),
    .gains_busy      (gains_busy),
    .slot_write      (slot_write),
    .slot_write_index(slot_write_index),
    .slot_bound      (slot_bound),
    .slot_used       (slot_used),
    .bank_bound      (u_slots.bank_bound_reg),
    .job_n0          (u_slots.job_n0_reg),
    .pilot_avail     (pilot_avail),
    .win_valid       (win_valid),
    .win_k           (win_k)
);
