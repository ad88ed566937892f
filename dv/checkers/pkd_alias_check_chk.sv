// ============================================================================
// pkd_alias_check_chk.sv : alias check assertions
// ============================================================================
`include "pkd_defines.vh"

module pkd_alias_check_chk (
    input wire       clk,
    input wire       aresetn,
    input wire       alias_run,
    input wire       alias_restart,
    input wire       alias_valid,
    input wire [8:0] skip_reg,
    input wire       valid_1_reg
);

  // ==========================================================================
  // Cycles since aresetn
  // ==========================================================================
  // A look back of n cycles is taken only once n edges have passed since the
  // reset, because a one-cycle reset leaves the values from before it there.
  logic [7:0] run_cycles;

  pkd_chk_run_cycles u_run_cycles (
      .clk    (clk),
      .aresetn(aresetn),
      .count  (run_cycles)
  );

  // ==========================================================================
  // Average
  // ==========================================================================
  a_no_verdict_when_stopped :
  assert property (@(posedge clk) disable iff (!aresetn) !alias_run |=> !alias_valid);

  a_no_verdict_after_restart :
  assert property (@(posedge clk) disable iff (!aresetn) alias_restart |=> !alias_valid);

  // A one-bit history of 16 cycles is cheap in simulation.
  /* verilator lint_off TICKCOUNT */
  a_verdict_latency :
  assert property (@(posedge clk) disable iff (!aresetn)
      run_cycles >= 8'd16 && alias_valid |-> $past(valid_1_reg, 16));
  /* verilator lint_on TICKCOUNT */

  a_no_sample_while_skipping :
  assert property (@(posedge clk) disable iff (!aresetn)
      $past(aresetn) && valid_1_reg |-> $past(skip_reg == 9'd0));

endmodule

bind pkd_alias_check pkd_alias_check_chk u_alias_check_chk (
    .clk          (clk),
    .aresetn      (aresetn),
    .alias_run    (alias_run),
    .alias_restart(alias_restart),
    .alias_valid  (alias_valid),
    .skip_reg     (skip_reg),
    .valid_1_reg  (valid_1_reg)
);
