// ============================================================================
// pkd_out_fifo_formal.sv : output FIFO order, count and progress proof
// ============================================================================
`include "pkd_defines.vh"

module pkd_out_fifo_formal #(
    parameter WIDTH = 4,
    parameter DEPTH = 8,
    parameter WAIT_LIMIT = 6,
    parameter RECENT = 3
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
  wire [  WIDTH-1:0] in_seq;

  pkd_out_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk    (clk),
      .aresetn(aresetn),
      .s_valid(s_valid),
      .s_data (in_seq),
      .count  (count),
      .m_valid(m_valid),
      .m_data (m_data),
      .m_ready(m_ready)
  );

  // ==========================================================================
  // Beat numbers
  // ==========================================================================
  // Beats are numbered modulo 2^WIDTH, which is distinct over the DEPTH beats
  // the FIFO can hold.
  wire [  WIDTH-1:0] out_seq;
  wire [COUNT_W-1:0] in_flight;
  wire [ WAIT_W-1:0] wait_count;
  wire               first;
  wire               checking;
  wire               pop = m_valid && m_ready;

  pkd_fifo_track_formal #(
      .WIDTH  (WIDTH),
      .COUNT_W(COUNT_W),
      .POP_W  (1),
      .WAIT_W (WAIT_W)
  ) track (
      .clk       (clk),
      .aresetn   (aresetn),
      .flush     (1'b0),
      .accept    (s_valid),
      .pop       (pop),
      .present   (m_valid),
      .in_seq    (in_seq),
      .out_seq   (out_seq),
      .in_flight (in_flight),
      .wait_count(wait_count),
      .first     (first),
      .checking  (checking)
  );

  // Beats accepted in the last RECENT cycles, which are the only ones that may
  // be held while m_valid is low.
  reg  [ RECENT-1:0] recent_reg;
  reg  [COUNT_W-1:0] recent_count;

  integer            recent_index;

  always @(posedge clk) begin
    if (!aresetn) begin
      recent_reg <= {RECENT{1'b0}};
    end else begin
      recent_reg <= {recent_reg[RECENT-2:0], s_valid};
    end
  end

  always @* begin
    recent_count = {COUNT_W{1'b0}};
    for (recent_index = 0; recent_index < RECENT; recent_index = recent_index + 1) begin
      recent_count = recent_count + {{(COUNT_W - 1) {1'b0}}, recent_reg[recent_index]};
    end
  end

  // Stalled beat
  reg             held_reg;
  reg [WIDTH-1:0] held_data_reg;

  always @(posedge clk) begin
    held_data_reg <= m_data;
    if (!aresetn) begin
      held_reg <= 1'b0;
    end else begin
      held_reg <= m_valid && !m_ready;
    end
  end

  // ==========================================================================
  // Writer rule of the output stage
  // ==========================================================================
  // The output stage writes only below DEPTH beats, counting the one in the
  // FIFO's kept entry. The proof takes immediate forms only, and simulation
  // samples the concurrent forms below, for the reason given in the pair FIFO
  // harness.
`ifdef FORMAL
  always @* begin
    if (first) begin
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
        assert (m_data == out_seq);
      end
      if (held_reg) begin
        assert (m_valid);
        assert (m_data == held_data_reg);
      end
      if (!m_valid) begin
        assert (in_flight <= recent_count);
      end
      assert (count == in_flight);
      assert (count <= CAPACITY);
      assert (wait_count < WAIT_LIMIT);
    end
  end

`else
  // ==========================================================================
  // Concurrent form for simulation
  // ==========================================================================
  writer_below_capacity :
  assume property (@(posedge clk) disable iff (!checking) s_valid |-> count < CAPACITY);

  beat_in_order :
  assert property (@(posedge clk) disable iff (!checking) m_valid |-> m_data == out_seq);

  beat_held_while_stalled :
  assert property (@(posedge clk) disable iff (!checking || !aresetn)
      m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));

  only_recent_beats_wait :
  assert property (@(posedge clk) disable iff (!checking) !m_valid |-> in_flight <= recent_count);

  count_counts_beats :
  assert property (@(posedge clk) disable iff (!checking) count == in_flight);

  count_bounded :
  assert property (@(posedge clk) disable iff (!checking) count <= CAPACITY);

  beat_reaches_output :
  assert property (@(posedge clk) disable iff (!checking || !aresetn)
      (in_flight != 0) && !m_valid |-> ##[1:WAIT_LIMIT] m_valid);
`endif

endmodule
