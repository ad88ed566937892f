// ============================================================================
// pkd_formal_tb.sv : random run of the proof harnesses
// ============================================================================
`timescale 1ns / 1ps
`include "pkd_defines.vh"

module pkd_formal_tb;

  // ==========================================================================
  // Run length
  // ==========================================================================
  localparam CYCLES = 200000;
  localparam RESET_CYCLES = 4;
  localparam PAIR_DEPTH = 4;
  localparam OUT_DEPTH = 8;

  reg clk = 1'b0;
  reg aresetn = 1'b0;

  always #1 clk = ~clk;

  // ==========================================================================
  // Harnesses
  // ==========================================================================
  reg       pair_flush = 1'b0;
  reg       pair_valid = 1'b0;
  reg [1:0] pair_pop = 2'd0;
  reg       out_valid = 1'b0;
  reg       out_ready = 1'b0;
  reg       gear_valid = 1'b0;
  reg [1:0] gear_drop = 2'd0;
  reg [`PKD_SMP_CPX_W-1:0] gear_junk = {`PKD_SMP_CPX_W{1'b0}};

  pkd_pair_fifo_formal #(
      .DEPTH(PAIR_DEPTH)
  ) u_pair (
      .clk    (clk),
      .aresetn(aresetn),
      .flush  (pair_flush),
      .s_valid(pair_valid),
      .pop    (pair_pop)
  );

  pkd_out_fifo_formal #(
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk    (clk),
      .aresetn(aresetn),
      .s_valid(out_valid),
      .m_ready(out_ready)
  );

  pkd_gearbox_formal u_gear (
      .clk       (clk),
      .aresetn   (aresetn),
      .in_valid  (gear_valid),
      .count_drop(gear_drop),
      .junk      (gear_junk)
  );

  reg        commit_presetn = 1'b0;
  reg        commit_write = 1'b0;
  reg [ 8:0] commit_p = 9'd32;
  reg [11:0] commit_m = 12'd64;
  reg [ 1:0] commit_format = 2'd2;
  reg [ 2:0] commit_k = 3'd2;
  reg [ 1:0] commit_em_iter = 2'd2;
  reg [ 1:0] commit_em_cand = 2'd1;
  reg [ 4:0] commit_ma_len = 5'd7;
  reg [ 3:0] commit_eq_taps = 4'd15;
  reg [23:0] commit_pn_var = 24'd0;
  reg        commit_flip = 1'b0;
  reg        commit_out_epoch = 1'b0;
  reg        commit_gains_busy = 1'b0;
  reg [ 1:0] commit_sync_state = 2'd0;

  pkd_ctrl_commit_formal u_commit (
      .clk         (clk),
      .aresetn     (aresetn),
      .presetn     (commit_presetn),
      .commit_write(commit_write),
      .set_p       (commit_p),
      .set_m       (commit_m),
      .set_format  (commit_format),
      .set_k       (commit_k),
      .set_em_iter (commit_em_iter),
      .set_em_cand (commit_em_cand),
      .set_ma_len  (commit_ma_len),
      .set_eq_taps (commit_eq_taps),
      .set_pn_var  (commit_pn_var),
      .epoch_flip  (commit_flip),
      .out_epoch   (commit_out_epoch),
      .gains_busy  (commit_gains_busy),
      .sync_state  (commit_sync_state)
  );

  // Accepted and refused checks and flips, so that a run that never reaches
  // the commit properties fails
  integer commit_accepts = 0;
  integer commit_refusals = 0;
  integer commit_flips = 0;

  always @(posedge clk) begin
    if (u_commit.commit_accepted) begin
      commit_accepts = commit_accepts + 1;
    end
    if (u_commit.commit_refused) begin
      commit_refusals = commit_refusals + 1;
    end
    if (commit_flip && aresetn) begin
      commit_flips = commit_flips + 1;
    end
  end

  // ==========================================================================
  // Stimulus within the writer and reader rules
  // ==========================================================================
  // Inputs change on the falling edge, where the outputs they depend on are
  // settled. Each run mixes long bursts with idle stretches through a slowly
  // changing load level.
  integer cycle;
  integer load;
  integer pop_pick;

  initial begin
    load = 50;
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      aresetn = (cycle >= RESET_CYCLES) && ($urandom % 5000 != 0);
      if ($urandom % 997 == 0) begin
        load = $urandom % 101;
      end

      pop_pick = $urandom % 4;
      pair_pop = (pop_pick > u_pair.m_count) ? u_pair.m_count[1:0] : pop_pick[1:0];
      if ($urandom % 100 < 30) begin
        pair_pop = 2'd0;
      end
      pair_flush = ($urandom % 400 == 0);
      pair_valid = ($urandom % 100 < load) && (u_pair.unread <= PAIR_DEPTH - 2) &&
          ((u_pair.occupancy < PAIR_DEPTH) || (pair_pop != 2'd0));

      out_valid = ($urandom % 100 < load) && (u_out.count < OUT_DEPTH);
      out_ready = ($urandom % 100 >= load / 2);

      gear_valid = ($urandom % 100 < 90);
      gear_drop = $urandom % 3;
      gear_junk = $urandom;

      // Commits of mostly valid sets, with some fields pushed past their
      // ranges, and flips only while a commit is pending
      commit_presetn = (cycle >= RESET_CYCLES) && ($urandom % 7000 != 0);
      commit_write = ($urandom % 60 == 0);
      commit_p = ($urandom % 8 == 0) ? $urandom : 9'd16 << ($urandom % 5);
      commit_m = ($urandom % 8 == 0) ? $urandom : 12'd4 << ($urandom % 7);
      commit_format = $urandom;
      commit_k = ($urandom % 8 == 0) ? $urandom : 3'd1 + ($urandom % 4);
      commit_em_iter = $urandom;
      commit_em_cand = ($urandom % 8 == 0) ? 2'd3 : $urandom % 3;
      commit_ma_len = ($urandom % 16 == 0) ? 5'd0 : 5'd1 + ($urandom % 31);
      commit_eq_taps = ($urandom % 8 == 0) ? $urandom : 4'd3 + 2 * ($urandom % 7);
      commit_pn_var = $urandom;
      commit_flip = u_commit.commit_pending && ($urandom % 40 == 0);
      commit_out_epoch = ($urandom % 4 == 0) ? ~u_commit.active_epoch : u_commit.active_epoch;
      commit_gains_busy = ($urandom % 100 < 10);
      commit_sync_state = $urandom;
    end
    $display("commit harness: %0d accepted, %0d refused, %0d flips", commit_accepts, commit_refusals,
             commit_flips);
    if ((commit_accepts == 0) || (commit_refusals == 0) || (commit_flips == 0)) begin
      $error("the commit harness saw no accepted check, refused check or flip");
    end
    $display("random run of the proof harnesses done after %0d cycles", CYCLES);
    $finish;
  end

endmodule
