// ============================================================================
// pkd_freq_loop_chk.sv : NCO step and fine loop assertions
// ============================================================================
`include "pkd_defines.vh"

module pkd_freq_loop_chk (
    input wire        clk,
    input wire        aresetn,
    input wire        seq_restart,
    input wire [23:0] step,
    input wire [ 7:0] step_version,
    input wire        loop_active,
    input wire        acq_pending,
    input wire        write_loop,
    input wire        write_estimate,
    input wire        write_alias,
    input wire        write_programmed,
    input wire        acq_done,
    input wire        pilot_valid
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
  // Step writes
  // ==========================================================================
  // Every change of the step is seen by the loop's pair check.
  a_step_has_version :
  assert property (@(posedge clk) disable iff (!aresetn)
      $past(aresetn) && step != $past(step) |-> step_version != $past(step_version));

  a_one_writer :
  assert property (@(posedge clk) disable iff (!aresetn) $onehot0(
      {write_loop, write_estimate, write_alias, write_programmed}
  ));

  a_loop_latency :
  assert property (@(posedge clk) disable iff (!aresetn || seq_restart)
      run_cycles >= 8'd4 && write_loop |-> $past(pilot_valid, 4));

  a_loop_only_when_active :
  assert property (@(posedge clk) disable iff (!aresetn) write_loop |-> loop_active);

  a_estimate_only_when_pending :
  assert property (@(posedge clk) disable iff (!aresetn) write_estimate |-> acq_pending);

  a_loop_waits_for_estimate :
  assert property (@(posedge clk) disable iff (!aresetn) acq_pending |-> !loop_active);

  a_done_follows_estimate :
  assert property (@(posedge clk) disable iff (!aresetn || seq_restart)
      $past(aresetn) && acq_done |-> $past(write_estimate));

endmodule

bind pkd_freq_loop pkd_freq_loop_chk u_freq_loop_chk (
    .clk             (clk),
    .aresetn         (aresetn),
    .seq_restart     (seq_restart),
    .step            (step),
    .step_version    (step_version),
    .loop_active     (loop_active),
    .acq_pending     (acq_pending),
    .write_loop      (write_loop),
    .write_estimate  (write_estimate),
    .write_alias     (write_alias),
    .write_programmed(write_programmed),
    .acq_done        (acq_done),
    .pilot_valid     (pilot_valid)
);
