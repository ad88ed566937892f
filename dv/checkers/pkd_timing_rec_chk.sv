// ============================================================================
// pkd_timing_rec_chk.sv : timing recovery and gearbox assertions
// ============================================================================
`include "pkd_defines.vh"

module pkd_timing_rec_chk #(
    parameter LANES   = 16,
    parameter COUNT_W = 5
) (
    input logic                      clk,
    input logic                      aresetn,
    input logic                      s_valid,
    input logic [              23:0] tim_step,
    input logic                      m_valid,
    input logic [`PKD_MAX_LANES-1:0] m_lane_valid,
    input logic [   `PKD_LANE_W-1:0] m_head_lane,
    input logic [              22:0] phase,
    input logic                      gear_valid,
    input logic [       COUNT_W-1:0] gear_count,
    input logic                      gear_carry,
    input logic                      loop_run,
    input logic [              23:0] nco_step,
    input logic                      tim_lock,
    input logic [              15:0] tim_integral
);

  // ==========================================================================
  // Limits
  // ==========================================================================
  localparam logic [23:0] STEP_MIN = 24'h43C000;
  localparam logic [23:0] STEP_MAX = 24'h44C000;
  localparam int SYMBOLS_MIN = (LANES == 16) ? 14 : 3;
  localparam int SYMBOLS_MAX = (LANES == 16) ? 16 : 4;
  localparam int LATENCY = 10;

  // ==========================================================================
  // Lane rule helpers
  // ==========================================================================
  function automatic logic [`PKD_MAX_LANES-1:0] run_mask(input int head, input int count);
    logic [2*`PKD_MAX_LANES-1:0] wide;
    logic [  `PKD_MAX_LANES-1:0] mask;
    wide = ((1 << count) - 1) << head;
    mask = '0;
    for (int lane = 0; lane < 2 * LANES; lane++) begin
      if (wide[lane]) mask[lane%LANES] = 1'b1;
    end
    return mask;
  endfunction

  int symbols;
  assign symbols = $countones(m_lane_valid);

  // ==========================================================================
  // Stream order bookkeeping
  // ==========================================================================
  logic [`PKD_LANE_W-1:0] head_expected_reg;
  logic [31:0] samples_in_reg;
  logic [31:0] symbols_out_reg;

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      head_expected_reg <= '0;
      samples_in_reg    <= '0;
      symbols_out_reg   <= '0;
    end else begin
      if (m_valid) begin
        head_expected_reg <= `PKD_LANE_W'((int'(m_head_lane) + symbols) % LANES);
        symbols_out_reg   <= symbols_out_reg + 32'(symbols);
      end
      if (gear_valid) begin
        samples_in_reg <= samples_in_reg + 32'(gear_count);
      end
    end
  end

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
  // Properties
  // ==========================================================================
  a_latency_in :
  assert property (@(posedge clk) disable iff (!aresetn) s_valid |-> ##LATENCY m_valid);

  a_latency_out :
  assert property (@(posedge clk) disable iff (!aresetn)
      run_cycles >= 8'(LATENCY) && m_valid |-> $past(s_valid, LATENCY));

  a_step_range :
  assert property (@(posedge clk) disable iff (!aresetn)
      s_valid |-> (tim_step >= STEP_MIN) && (tim_step <= STEP_MAX));

  a_loop_step_range :
  assert property (@(posedge clk) disable iff (!aresetn)
      loop_run |-> (nco_step >= STEP_MIN) && (nco_step <= STEP_MAX));

  a_loop_off_step :
  assert property (@(posedge clk) disable iff (!aresetn) !loop_run |-> nco_step == tim_step);

  a_loop_off_clear :
  assert property (@(posedge clk) disable iff (!aresetn)
      !loop_run |=> (tim_integral == '0) && !tim_lock);

  a_phase_range :
  assert property (@(posedge clk) disable iff (!aresetn) phase < 23'(STEP_MAX));

  a_symbol_count :
  assert property (@(posedge clk) disable iff (!aresetn)
      m_valid |-> (symbols >= SYMBOLS_MIN) && (symbols <= SYMBOLS_MAX));

  a_lane_run :
  assert property (@(posedge clk) disable iff (!aresetn) m_valid |-> m_lane_valid == run_mask(
      int'(m_head_lane), symbols
  ));

  a_head_follows :
  assert property (@(posedge clk) disable iff (!aresetn)
      m_valid |-> m_head_lane == head_expected_reg);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!aresetn) !m_valid |-> m_lane_valid == '0);

  // Every T/2 sample from the interpolator leaves in a symbol or waits as the
  // carried sample.
  a_samples_kept :
  assert property (@(posedge clk) disable iff (!aresetn)
      run_cycles >= 8'd2 && m_valid |-> 2 * (symbols_out_reg + 32'(symbols)) + 32'($past(
      gear_carry
  )) == $past(
      samples_in_reg
  ));

endmodule

bind pkd_timing_rec pkd_timing_rec_chk #(
    .LANES  (LANES),
    .COUNT_W(COUNT_W)
) u_timing_rec_chk (
    .clk         (clk),
    .aresetn     (aresetn),
    .s_valid     (s_valid),
    .tim_step    (tim_step),
    .m_valid     (m_valid),
    .m_lane_valid(m_lane_valid),
    .m_head_lane (m_head_lane),
    .phase       (u_nco.phase_reg),
    .gear_valid  (u_gearbox.in_valid),
    .gear_count  (u_gearbox.in_count),
    .gear_carry  (u_gearbox.carry_reg),
    .loop_run    (loop_run),
    .nco_step    (nco_step),
    .tim_lock    (tim_lock),
    .tim_integral(tim_integral)
);
