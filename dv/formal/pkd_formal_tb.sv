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
    end
    $display("random run of the proof harnesses done after %0d cycles", CYCLES);
    $finish;
  end

endmodule
