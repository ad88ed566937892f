// ============================================================================
// pkd_eq_conv_chk.sv : convergence measure assertions
// ============================================================================
`include "pkd_defines.vh"

module pkd_eq_conv_chk (
    input logic                      clk,
    input logic                      aresetn,
    input logic                      clear,
    input logic [`PKD_EQ_CONV_W-1:0] conv_ctrl,
    input logic [              31:0] conv_status,
    input logic                      converged,
    input logic                      update,
    input logic                      started,
    input logic [              15:0] mean,
    input logic [               3:0] run,
    input logic [              19:0] smooth,
    input logic [              19:0] low,
    input logic [               2:0] stall
);

  // ==========================================================================
  // Rules from the register fields
  // ==========================================================================
  int hold_least;
  int settle_least;
  int ceiling;
  logic run_rule;
  logic settled_rule;

  assign hold_least   = (conv_ctrl[`PKD_EQ_CONV_HOLD] == 0) ? 1 : int'(conv_ctrl[`PKD_EQ_CONV_HOLD]);
  assign settle_least = (conv_ctrl[`PKD_EQ_CONV_SETTLE] == 0) ? 1 : int'(conv_ctrl[`PKD_EQ_CONV_SETTLE]);
  assign ceiling      = int'(conv_ctrl[`PKD_EQ_CONV_CEILING]);
  assign run_rule     = int'(run) >= hold_least;
  assign settled_rule = (int'(stall) >= settle_least) && (int'(smooth) <= 16 * ceiling);

  // Smoothed mean and low mark after an update, from the chapter's formulas
  int smooth_step;
  assign smooth_step = int'(smooth) + ((16 * int'(mean) - int'(smooth)) >>> 2);

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_converged_rules :
  assert property (@(posedge clk) disable iff (!aresetn) converged == (run_rule || settled_rule));

  a_status_fields :
  assert property (@(posedge clk) disable iff (!aresetn)
      conv_status[31:24] == ((smooth >> 4) > 255 ? 8'd255 : smooth[11:4]) &&
      conv_status[23:21] == stall && conv_status[20] == converged);

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!aresetn)
      clear |=> !started && smooth == '0 && low == '0 && stall == '0 && run == '0 && !converged);

  a_first_block :
  assert property (@(posedge clk) disable iff (!aresetn)
      update && !started && !clear |=> started && smooth == {$past(mean), 4'd0} && low == smooth && stall == '0);

  a_smooth_step :
  assert property (@(posedge clk) disable iff (!aresetn)
      update && started && !clear |=> int'(smooth) == $past(smooth_step));

  a_new_low :
  assert property (@(posedge clk) disable iff (!aresetn)
      update && started && !clear && smooth_step <= int'(low) - 16 |=> low == smooth && stall == '0);

  a_no_new_low :
  assert property (@(posedge clk) disable iff (!aresetn)
      update && started && !clear && smooth_step > int'(low) - 16 |=>
      $stable(low) && int'(stall) == ($past(stall) == 3'd7 ? 7 : int'($past(stall)) + 1));

  a_quiet_between_blocks :
  assert property (@(posedge clk) disable iff (!aresetn)
      !update && !clear |=> $stable(smooth) && $stable(low) && $stable(stall) && $stable(started));

  // Without a new low the smoothed mean stays above the low mark less one unit.
  a_low_mark_bound :
  assert property (@(posedge clk) disable iff (!aresetn) started |-> int'(smooth) + 15 >= int'(low));

  // ==========================================================================
  // Coverage of the two rules
  // ==========================================================================
  c_settled_alone :
  cover property (@(posedge clk) disable iff (!aresetn) converged && !run_rule);

  c_run_alone :
  cover property (@(posedge clk) disable iff (!aresetn) converged && !settled_rule);

  c_stalled_above_ceiling :
  cover property (@(posedge clk) disable iff (!aresetn)
      int'(stall) >= settle_least && int'(smooth) > 16 * ceiling);

  c_stall_saturated :
  cover property (@(posedge clk) disable iff (!aresetn) stall == 3'd7);

  c_clear_after_settling :
  cover property (@(posedge clk) disable iff (!aresetn) clear && settled_rule);

endmodule

bind pkd_eq_conv pkd_eq_conv_chk u_eq_conv_chk (
    .clk        (clk),
    .aresetn    (aresetn),
    .clear      (clear),
    .conv_ctrl  (conv_ctrl),
    .conv_status(conv_status),
    .converged  (converged),
    .update     (update_reg),
    .started    (started_reg),
    .mean       (mean_reg),
    .run        (run_reg),
    .smooth     (smooth_reg),
    .low        (low_reg),
    .stall      (stall_reg)
);
