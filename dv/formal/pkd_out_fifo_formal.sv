// ============================================================================
// pkd_out_fifo_formal.sv : output FIFO order, count and progress proof
// ============================================================================
`include "pkd_defines.vh"

module pkd_out_fifo_formal #(
    parameter WIDTH = 4,
    parameter DEPTH = 8,
    parameter WAIT_LIMIT = 6
) (
    input wire clk,
    input wire aresetn,
    input wire s_valid,
    input wire m_ready
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam COUNT_W = 5;
  localparam WAIT_W = 4;
  localparam [COUNT_W-1:0] CAPACITY = DEPTH;

  // ==========================================================================
  // Design
  // ==========================================================================
  wire [COUNT_W-1:0] count;
  wire               m_valid;
  wire [  WIDTH-1:0] m_data;
  reg  [  WIDTH-1:0] in_seq_reg;

  pkd_out_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk    (clk),
      .aresetn(aresetn),
      .s_valid(s_valid),
      .s_data (in_seq_reg),
      .count  (count),
      .m_valid(m_valid),
      .m_data (m_data),
      .m_ready(m_ready)
  );

  // ==========================================================================
  // Sequence numbers
  // ==========================================================================
  // Beats carry their own arrival number modulo 2^WIDTH, which is distinct
  // over the DEPTH beats the FIFO can hold. The FIFO never looks at the data.
  reg  [  WIDTH-1:0] out_seq_reg;
  reg  [COUNT_W-1:0] in_flight_reg;
  reg  [ WAIT_W-1:0] wait_reg;
  reg                held_reg;
  reg  [  WIDTH-1:0] held_data_reg;
  reg                reset_done_reg = 1'b0;
  reg                first_reg = 1'b1;
  wire               pop = m_valid && m_ready;

  always @(posedge clk) begin
    first_reg <= 1'b0;
    held_data_reg <= m_data;
    if (!aresetn) begin
      reset_done_reg <= 1'b1;
      in_seq_reg     <= {WIDTH{1'b0}};
      out_seq_reg    <= {WIDTH{1'b0}};
      in_flight_reg  <= {COUNT_W{1'b0}};
      wait_reg       <= {WAIT_W{1'b0}};
      held_reg       <= 1'b0;
    end else begin
      in_seq_reg <= in_seq_reg + {{(WIDTH - 1) {1'b0}}, s_valid};
      out_seq_reg <= out_seq_reg + {{(WIDTH - 1) {1'b0}}, pop};
      in_flight_reg <= in_flight_reg + {{(COUNT_W - 1) {1'b0}}, s_valid} -
          {{(COUNT_W - 1) {1'b0}}, pop};
      held_reg <= m_valid && !m_ready;
      if ((in_flight_reg != {COUNT_W{1'b0}}) && !m_valid) begin
        wait_reg <= wait_reg + 1'b1;
      end else begin
        wait_reg <= {WAIT_W{1'b0}};
      end
    end
  end

  // Checks start one cycle after the first reset cycle, so that a concurrent
  // check never samples the values from before reset.
  reg checking_reg = 1'b0;

  always @(posedge clk) begin
    checking_reg <= reset_done_reg;
  end

  wire checking = checking_reg;

  // ==========================================================================
  // Writer rule of the output stage
  // ==========================================================================
  // The output stage writes only below DEPTH beats, counting the one in the
  // FIFO's kept entry. The proof takes immediate forms only, and simulation
  // samples the concurrent forms below, for the reason given in the pair FIFO
  // harness.
`ifdef FORMAL
  always @* begin
    if (first_reg) begin
      assume (!aresetn);
    end
    if (s_valid) begin
      assume (count < CAPACITY);
    end
  end

  // ==========================================================================
  // Properties for the proof
  // ==========================================================================
  always @* begin
    if (checking) begin
      if (m_valid) begin
        assert (m_data == out_seq_reg);
      end
      if (held_reg) begin
        assert (m_valid);
        assert (m_data == held_data_reg);
      end
      assert (count == in_flight_reg);
      assert (count <= CAPACITY);
      assert (wait_reg < WAIT_LIMIT);
    end
  end

`else
  // ==========================================================================
  // Concurrent form for simulation
  // ==========================================================================
  writer_below_capacity :
  assume property (@(posedge clk) disable iff (!checking) s_valid |-> count < CAPACITY);

  beat_in_order :
  assert property (@(posedge clk) disable iff (!checking) m_valid |-> m_data == out_seq_reg);

  beat_held_while_stalled :
  assert property (@(posedge clk) disable iff (!checking || !aresetn)
      m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));

  count_counts_beats :
  assert property (@(posedge clk) disable iff (!checking) count == in_flight_reg);

  count_bounded :
  assert property (@(posedge clk) disable iff (!checking) count <= CAPACITY);

  beat_reaches_output :
  assert property (@(posedge clk) disable iff (!checking || !aresetn)
      (in_flight_reg != 0) && !m_valid |-> ##[1:WAIT_LIMIT] m_valid);
`endif

endmodule
