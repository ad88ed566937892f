// ============================================================================
// pkd_mimo_eq_chk.sv : MIMO equalizer assertions
// ============================================================================
`include "pkd_defines.vh"

module pkd_mimo_eq_chk #(
    parameter LANES = 16
) (
    input logic                clk,
    input logic                aresetn,
    input logic                s_valid,
    input logic [        15:0] s_lane_valid,
    input logic [         3:0] s_head_lane,
    input logic                m_valid,
    input logic [        15:0] m_lane_valid,
    input logic [         3:0] m_head_lane,
    input logic [48*LANES-1:0] m_data
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int LATENCY = 7;
  localparam int LANE_BITS = $clog2(LANES);
  localparam logic [15:0] LANE_MASK = 16'((32'd1 << LANES) - 1);

  // ==========================================================================
  // Lane rule at the input
  // ==========================================================================
  // The run of valid lanes starts at the head lane and has no hole.
  logic [15:0] expected_run;
  logic [4:0] run_length;
  logic [LANE_BITS-1:0] next_head;
  logic [LANE_BITS-1:0] next_head_reg;
  logic seen_reg;

  always_comb begin
    run_length = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      run_length = run_length + 5'(s_lane_valid[lane]);
    end
    expected_run = '0;
    for (int offset = 0; offset < LANES; offset++) begin
      if (offset < int'(run_length)) begin
        expected_run[(int'(s_head_lane[LANE_BITS-1:0])+offset)%LANES] = 1'b1;
      end
    end
    next_head = s_head_lane[LANE_BITS-1:0] + LANE_BITS'(run_length);
  end

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      seen_reg      <= 1'b0;
      next_head_reg <= '0;
    end else if (s_valid) begin
      seen_reg      <= 1'b1;
      next_head_reg <= next_head;
    end
  end

  // ==========================================================================
  // Output lanes
  // ==========================================================================
  logic invalid_lane_nonzero;

  always_comb begin
    invalid_lane_nonzero = 1'b0;
    for (int pol = 0; pol < 2; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (!m_lane_valid[lane] && m_data[(pol*LANES+lane)*24+:24] != '0) begin
          invalid_lane_nonzero = 1'b1;
        end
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
  a_input_run :
  assert property (@(posedge clk) disable iff (!aresetn)
      s_valid |-> (s_lane_valid & LANE_MASK) == expected_run && s_lane_valid != '0);

  a_input_continues :
  assert property (@(posedge clk) disable iff (!aresetn)
      s_valid && seen_reg |-> s_head_lane[LANE_BITS-1:0] == next_head_reg);

  a_latency_in :
  assert property (@(posedge clk) disable iff (!aresetn) s_valid |-> ##LATENCY m_valid);

  a_latency_out :
  assert property (@(posedge clk) disable iff (!aresetn)
      run_cycles >= 8'(LATENCY) && m_valid |-> $past(s_valid, LATENCY));

  a_lanes_kept :
  assert property (@(posedge clk) disable iff (!aresetn)
      s_valid |-> ##LATENCY m_lane_valid == $past(
      s_lane_valid, LATENCY
  ) && m_head_lane == $past(
      s_head_lane, LATENCY
  ));

  a_invalid_lanes_zero :
  assert property (@(posedge clk) disable iff (!aresetn) m_valid |-> !invalid_lane_nonzero);

endmodule

bind pkd_mimo_eq pkd_mimo_eq_chk #(
    .LANES(LANES)
) u_mimo_eq_chk (
    .clk         (clk),
    .aresetn     (aresetn),
    .s_valid     (s_valid),
    .s_lane_valid(s_lane_valid),
    .s_head_lane (s_head_lane),
    .m_valid     (m_valid),
    .m_lane_valid(m_lane_valid),
    .m_head_lane (m_head_lane),
    .m_data      (m_data)
);
