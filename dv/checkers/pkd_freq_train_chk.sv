// ============================================================================
// pkd_freq_train_chk.sv : training estimate assertions
// ============================================================================
`include "pkd_defines.vh"

module pkd_freq_train_chk #(
    parameter BEAT_ADDR_W = 3
) (
    input wire                   clk,
    input wire                   aresetn,
    input wire [            2:0] state_reg,
    input wire                   write_beat,
    input wire                   read_active_reg,
    input wire [BEAT_ADDR_W-1:0] read_beat_reg,
    input wire [BEAT_ADDR_W-1:0] write_beat_reg,
    input wire                   capture_last,
    input wire                   estimate_valid
);

  localparam [2:0] ST_FINISH = 3'd5;
  localparam ESTIMATE_LATENCY = 175;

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
  // Sequence and buffer
  // ==========================================================================
  a_state_legal :
  assert property (@(posedge clk) disable iff (!aresetn) state_reg <= ST_FINISH);

  // The beat buffer is one-port, so capture and the passes never meet.
  a_one_port :
  assert property (@(posedge clk) disable iff (!aresetn) !(write_beat && read_active_reg));

  a_read_within_capture :
  assert property (@(posedge clk) disable iff (!aresetn)
      read_active_reg |-> (read_beat_reg < write_beat_reg));

  // The estimate leaves a fixed number of cycles after the training's last beat.
  /* verilator lint_off TICKCOUNT */
  a_estimate_latency :
  assert property (@(posedge clk) disable iff (!aresetn)
      run_cycles >= 8'(ESTIMATE_LATENCY) && estimate_valid |-> $past(capture_last, ESTIMATE_LATENCY));
  /* verilator lint_on TICKCOUNT */

  a_estimate_pulse :
  assert property (@(posedge clk) disable iff (!aresetn) estimate_valid |=> !estimate_valid);

endmodule

bind pkd_freq_train pkd_freq_train_chk #(
    .BEAT_ADDR_W(BEAT_ADDR_W)
) u_freq_train_chk (
    .clk            (clk),
    .aresetn        (aresetn),
    .state_reg      (state_reg),
    .write_beat     (write_beat),
    .read_active_reg(read_active_reg),
    .read_beat_reg  (read_beat_reg),
    .write_beat_reg (write_beat_reg),
    .capture_last   (capture_last),
    .estimate_valid (estimate_valid)
);
