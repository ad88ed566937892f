// ============================================================================
// pkd_kalman_chk.sv : Kalman smoother record, slot and queue checks
// ============================================================================
`include "pkd_defines.vh"

module pkd_kalman_chk (
    input logic                   clk,
    input logic                   aresetn,
    input logic                   pilot_take,
    input logic [`PKD_BSEQ_W-1:0] pilot_block_seq,
    input logic                   pilot_epoch,
    input logic                   commit_start,
    input logic [ `PKD_GEN_W-1:0] lock_gen,
    input logic                   rec_valid,
    input logic [ `PKD_REC_W-1:0] rec_data,
    input logic                   gains_busy,
    input logic                   slot_write,
    input logic [            1:0] slot_write_index,
    input logic [            3:0] slot_bound,
    input logic [            3:0] slot_used,
    input logic [            1:0] bank_bound,
    input logic                   job_n0,
    input logic [            4:0] pilot_avail,
    input logic                   win_valid,
    input logic [            2:0] win_k,
    input logic                   pilot_sf,
    input logic [            8:0] pilot_p,
    input logic [           19:0] pilot_pos,
    input logic                   start_n0,
    input logic                   engine_idle,
    input logic                   free_found,
    input logic                   switch_pending,
    input logic                   switch_ready,
    input logic                   switch_now,
    input logic [           19:0] switch_ref,
    input logic [           13:0] switch_dist,
    input logic                   job_start,
    input logic [           23:0] job_pn_var,
    input logic [           23:0] set_n0,
    input logic [`PKD_COEF_W-1:0] set_coef
);

  // ==========================================================================
  // Limits
  // ==========================================================================
  localparam logic [4:0] AVAIL_MAX = 5'd5;
  localparam logic [2:0] K_MAX = 3'd4;
  localparam int GAIN_CYCLES = 250;
  localparam int LATENCY = 24;
  localparam int AGE_W = 6;
  localparam logic [`PKD_BSEQ_W-1:0] PASS_SPAN = `PKD_BSEQ_W'(K_MAX);

  // ==========================================================================
  // Register runs
  // ==========================================================================
  // A run starts at a taken pilot whose block number does not follow the last
  // one taken, or at the first pilot taken after a change of lock_gen.
  logic                   run_started_reg;
  logic [`PKD_BSEQ_W-1:0] taken_seq_reg;
  logic [ `PKD_GEN_W-1:0] gen_seen_reg;
  logic                   gen_change;
  logic                   run_restart;

  assign gen_change = (lock_gen != gen_seen_reg);
  assign run_restart = pilot_take &&
      (!run_started_reg || gen_change || pilot_block_seq != taken_seq_reg + 1'b1);

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      run_started_reg <= 1'b0;
      taken_seq_reg   <= '0;
      gen_seen_reg    <= '0;
    end else begin
      gen_seen_reg <= lock_gen;
      if (pilot_take) begin
        run_started_reg <= 1'b1;
        taken_seq_reg   <= pilot_block_seq;
      end else if (gen_change) begin
        run_started_reg <= 1'b0;
      end
    end
  end

  // Records of the old run leave at most 22 cycles after a restart and those
  // of the new run at least 25 cycles after it, so the restart delayed by 24
  // cycles marks where the two runs meet at the output.
  logic [    LATENCY-1:0] restart_pipe_reg;
  logic [`PKD_BSEQ_W-1:0] first_pipe_reg   [LATENCY];

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      restart_pipe_reg <= '0;
    end else begin
      restart_pipe_reg <= {restart_pipe_reg[LATENCY-2:0], run_restart};
    end
  end

  always_ff @(posedge clk) begin
    first_pipe_reg[0] <= pilot_block_seq;
    for (int stage = 1; stage < LATENCY; stage++) begin
      first_pipe_reg[stage] <= first_pipe_reg[stage-1];
    end
  end

  // ==========================================================================
  // Record order
  // ==========================================================================
  logic [`PKD_BSEQ_W-1:0] rec_seq;
  logic [ `PKD_GEN_W-1:0] rec_gen;
  logic [`PKD_BSEQ_W-1:0] last_seq_reg;
  logic [ `PKD_GEN_W-1:0] last_gen_reg;
  logic                   last_valid_reg;
  logic                   run_new_reg;
  logic [`PKD_BSEQ_W-1:0] run_first_reg;
  logic                   gen_since_reg;
  logic                   gen_near_reg;
  logic [      AGE_W-1:0] gen_age_reg;
  logic                   gen_relax;
  logic [`PKD_BSEQ_W-1:0] rec_offset;
  logic [`PKD_BSEQ_W-1:0] last_offset;

  assign rec_seq = rec_data[`PKD_REC_BLOCK_SEQ];
  assign rec_gen = rec_data[`PKD_REC_GEN];
  assign rec_offset = rec_seq - run_first_reg;
  assign last_offset = last_seq_reg - run_first_reg;

  // A change of lock_gen drops records in flight, so records that leave
  // within one latency of a change are not compared with each other.
  assign gen_relax = gen_change || gen_since_reg || gen_near_reg;

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      last_valid_reg <= 1'b0;
      last_seq_reg   <= '0;
      last_gen_reg   <= '0;
      run_new_reg    <= 1'b0;
      run_first_reg  <= '0;
      gen_since_reg  <= 1'b0;
      gen_near_reg   <= 1'b0;
      gen_age_reg    <= '1;
    end else begin
      if (rec_valid) begin
        last_valid_reg <= 1'b1;
        last_seq_reg   <= rec_seq;
        last_gen_reg   <= rec_gen;
        run_new_reg    <= 1'b0;
        gen_since_reg  <= 1'b0;
        gen_near_reg   <= gen_change || gen_age_reg <= AGE_W'(LATENCY);
      end
      if (restart_pipe_reg[LATENCY-1]) begin
        run_new_reg   <= 1'b1;
        run_first_reg <= first_pipe_reg[LATENCY-1];
      end
      if (gen_change) begin
        gen_since_reg <= 1'b1;
        gen_age_reg   <= '0;
      end else if (gen_age_reg != '1) begin
        gen_age_reg <= gen_age_reg + 1'b1;
      end
    end
  end

  // Within a run, records follow in block order with consecutive numbers,
  // except that the run's first K - 1 blocks may be passed over.
  a_record_order :
  assert property (@(posedge clk) disable iff (!aresetn)
      rec_valid && last_valid_reg && rec_gen == last_gen_reg && !run_new_reg && !gen_relax |->
      rec_seq == last_seq_reg + 1'b1 || (rec_offset < PASS_SPAN && rec_offset > last_offset));

  // the first record of a run is that of block f + K - 1 for its first pilot f
  a_record_run_start :
  assert property (@(posedge clk) disable iff (!aresetn)
      rec_valid && run_new_reg && !gen_relax |-> rec_offset < PASS_SPAN);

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
  // N0 changes
  // ==========================================================================
  // Pilot positions are counted here again, one P of the previous pilot's
  // epoch per taken pilot, to check the unit's own count.
  logic        position_valid_reg;
  logic [19:0] position_reg;
  logic [ 8:0] position_p_reg;
  logic [19:0] own_position;
  logic [19:0] own_gap;
  logic        switch_qualifies;

  assign own_position = position_valid_reg ? position_reg + 20'(position_p_reg) : '0;
  assign own_gap = own_position - switch_ref;
  assign switch_qualifies = pilot_take && switch_pending && pilot_sf && !own_gap[19] &&
      own_gap >= 20'(switch_dist);

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      position_valid_reg <= 1'b0;
      position_reg       <= '0;
      position_p_reg     <= '0;
    end else if (pilot_take) begin
      position_valid_reg <= 1'b1;
      position_reg       <= own_position;
      position_p_reg     <= pilot_p;
    end
  end

  a_pilot_position :
  assert property (@(posedge clk) disable iff (!aresetn) pilot_take |-> pilot_pos == own_position);

  // The switch pilot is fixed by the stream, so its set must be complete by
  // then and the switch must not wait for the engine.
  a_n0_switch_set_ready :
  assert property (@(posedge clk) disable iff (!aresetn) switch_qualifies |-> switch_ready);

  a_n0_switch_point :
  assert property (@(posedge clk) disable iff (!aresetn) switch_qualifies |-> switch_now);

  a_n0_switch_only_there :
  assert property (@(posedge clk) disable iff (!aresetn) switch_now |-> switch_qualifies);

  a_n0_job_engine_idle :
  assert property (@(posedge clk) disable iff (!aresetn) start_n0 |-> engine_idle && free_found);

  // ==========================================================================
  // Gain set scale and slope
  // ==========================================================================
  // PN_VAR is taken at the start of a job, because the engine reads it only
  // then. Every N0 from 0 to 2^24 - 1 is legal, and a zero divisor gives an
  // all-ones quotient.
  localparam logic [39:0] QUOTIENT_MAX = '1;
  localparam logic [63:0] LLR_MAX = (64'd1 << `PKD_REC_LLR_W) - 64'd1;
  localparam logic [63:0] S_MAX = (64'd1 << 29) - 64'd1;
  localparam logic [63:0] V1_MAX = (64'd1 << 24) - 64'd1;

  logic [23:0] job_pn_var_reg;

  always_ff @(posedge clk) begin
    if (job_start) begin
      job_pn_var_reg <= job_pn_var;
    end
  end

  // The set's fields sit in the record from REC_J0 upwards.
  logic [`PKD_REC_W-1:0] set_record;
  logic [39:0] llr_quotient;
  logic [39:0] s_quotient;
  logic [63:0] llr_rounded;
  logic [63:0] s_limited;
  logic [63:0] v1_rounded;
  logic [63:0] expected_llr;
  logic [63:0] expected_v1;

  assign set_record = {set_coef, {(`PKD_REC_W - `PKD_COEF_W) {1'b0}}};

  always_comb begin
    llr_quotient = (set_n0 == '0) ? QUOTIENT_MAX : 40'((64'd1 << 35) / 64'(set_n0));
    s_quotient = (set_n0 == '0) ? QUOTIENT_MAX : 40'((64'(job_pn_var_reg) << 11) / 64'(set_n0));
    llr_rounded = (64'(llr_quotient) + 64'd1) >> 1;
    expected_llr = (llr_rounded > LLR_MAX) ? LLR_MAX : llr_rounded;
    s_limited = (64'(s_quotient) > S_MAX) ? S_MAX : 64'(s_quotient);
    v1_rounded = (s_limited + 64'd16) >> 5;
    expected_v1 = (v1_rounded > V1_MAX) ? V1_MAX : v1_rounded;
  end

  a_set_llr_scale :
  assert property (@(posedge clk) disable iff (!aresetn)
      slot_write |-> 64'(set_record[`PKD_REC_LLR_SCALE]) == expected_llr);

  a_set_v1 :
  assert property (@(posedge clk) disable iff (!aresetn)
      slot_write |-> 64'(set_record[`PKD_REC_V1]) == expected_v1);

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

  c_run_restart :
  cover property (@(posedge clk) disable iff (!aresetn)
      rec_valid && last_valid_reg && rec_gen == last_gen_reg && run_new_reg && !gen_relax &&
      rec_seq != last_seq_reg + 1'b1);

  c_queue_full :
  cover property (@(posedge clk) disable iff (!aresetn) pilot_avail == AVAIL_MAX);

  c_n0_estimate_switch :
  cover property (@(posedge clk) disable iff (!aresetn) switch_now && switch_dist == 14'd8192);

  // The path from pilot K to pilot K+1 leaves the signed phase range when
  // the record's mean plus its wrapped difference overflows 16 bits.
  logic signed [16:0] path_end_x;
  logic signed [16:0] path_end_y;
  assign path_end_x = $signed(rec_data[`PKD_REC_MEAN_X]) + $signed(rec_data[`PKD_REC_DELTA_X]);
  assign path_end_y = $signed(rec_data[`PKD_REC_MEAN_Y]) + $signed(rec_data[`PKD_REC_DELTA_Y]);

  c_cross_pi_x :
  cover property (@(posedge clk) disable iff (!aresetn)
      rec_valid && (path_end_x > 17'sd32767 || path_end_x < -17'sd32768));

  c_cross_pi_y :
  cover property (@(posedge clk) disable iff (!aresetn)
      rec_valid && (path_end_y > 17'sd32767 || path_end_y < -17'sd32768));

endmodule

bind pkd_kalman pkd_kalman_chk u_pkd_kalman_chk (
    .clk             (clk),
    .aresetn         (aresetn),
    .pilot_take      (pilot_take),
    .pilot_block_seq (pilot_block_seq),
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
    .win_k           (win_k),
    .pilot_sf        (pilot_sf),
    .pilot_p         (u_slots.pilot_p),
    .pilot_pos       (u_slots.pilot_pos),
    .start_n0        (u_slots.start_n0),
    .engine_idle     (u_slots.engine_idle),
    .free_found      (u_slots.free_found),
    .switch_pending  (u_slots.switch_pending_reg),
    .switch_ready    (u_slots.switch_ready_reg),
    .switch_now      (u_slots.switch_now),
    .switch_ref      (u_slots.switch_ref_reg),
    .switch_dist     (u_slots.switch_dist_reg),
    .job_start       (u_slots.start_commit || u_slots.start_n0),
    .job_pn_var      (u_slots.job_cfg[`PKD_CFG_PN_VAR]),
    .set_n0          (u_slots.job_n0_used_reg),
    .set_coef        (u_slots.set_coef)
);
