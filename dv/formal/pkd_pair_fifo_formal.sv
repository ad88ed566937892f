// ============================================================================
// pkd_pair_fifo_formal.sv : pair FIFO order, count and progress proof
// ============================================================================
`include "pkd_defines.vh"

module pkd_pair_fifo_formal #(
    parameter WIDTH = 4,
    parameter DEPTH = 4,
    parameter QUEUE = 5,
    parameter WAIT_LIMIT = 5
) (
    input wire       clk,
    input wire       aresetn,
    input wire       flush,
    input wire       s_valid,
    input wire [1:0] pop
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam PTR_W = $clog2(DEPTH) + 1;
  localparam WAIT_W = 4;
  localparam [PTR_W-1:0] FULL = DEPTH;
  localparam [PTR_W-1:0] UNREAD_LIMIT = DEPTH - 2;

  // ==========================================================================
  // Design
  // ==========================================================================
  wire [QUEUE*WIDTH-1:0] m_queue;
  wire [            2:0] m_count;
  wire [      PTR_W-1:0] occupancy;
  wire [      PTR_W-1:0] unread;
  reg  [      WIDTH-1:0] in_seq_reg;

  pkd_pair_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .QUEUE(QUEUE)
  ) dut (
      .clk      (clk),
      .aresetn  (aresetn),
      .flush    (flush),
      .s_valid  (s_valid),
      .s_data   (in_seq_reg),
      .m_queue  (m_queue),
      .m_count  (m_count),
      .pop      (pop),
      .occupancy(occupancy),
      .unread   (unread)
  );

  // ==========================================================================
  // Sequence numbers
  // ==========================================================================
  // Entries carry their own arrival number, so a lost, repeated or reordered
  // entry shows as a wrong number at the queue. The FIFO never looks at the
  // data, so distinct numbers over every entry in flight are enough.
  reg  [ WIDTH-1:0] out_seq_reg;
  reg  [ PTR_W-1:0] in_flight_reg;
  reg  [WAIT_W-1:0] wait_reg;
  reg               reset_done_reg = 1'b0;
  reg               first_reg = 1'b1;
  wire              accept = s_valid && !flush;

  always @(posedge clk) begin
    first_reg <= 1'b0;
    if (!aresetn) begin
      reset_done_reg <= 1'b1;
      in_seq_reg     <= {WIDTH{1'b0}};
      out_seq_reg    <= {WIDTH{1'b0}};
      in_flight_reg  <= {PTR_W{1'b0}};
      wait_reg       <= {WAIT_W{1'b0}};
    end else begin
      in_seq_reg <= in_seq_reg + {{(WIDTH - 1) {1'b0}}, accept};
      if (flush) begin
        out_seq_reg   <= in_seq_reg;
        in_flight_reg <= {PTR_W{1'b0}};
      end else begin
        out_seq_reg <= out_seq_reg + {{(WIDTH - 2) {1'b0}}, pop};
        in_flight_reg <= in_flight_reg + {{(PTR_W - 1) {1'b0}}, accept} -
            {{(PTR_W - 2) {1'b0}}, pop};
      end
      if ((in_flight_reg != {PTR_W{1'b0}}) && (m_count == 3'd0) && !flush) begin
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
  // Writer and reader rules of the store
  // ==========================================================================
  // The proof takes immediate forms only. Simulation samples the concurrent
  // forms below instead, because an immediate check in a combinational block
  // also sees the values between two register updates of one clock edge.
`ifdef FORMAL
  always @* begin
    if (first_reg) begin
      assume (!aresetn);
    end
    assume (pop <= m_count);
    if (s_valid) begin
      assume (unread <= UNREAD_LIMIT);
      assume ((occupancy < FULL) || (pop != 2'd0));
    end
  end

  // ==========================================================================
  // Properties for the proof
  // ==========================================================================
  integer index;

  always @* begin
    if (checking) begin
      for (index = 0; index < QUEUE; index = index + 1) begin
        if (index < m_count) begin
          assert (m_queue[index*WIDTH+:WIDTH] == out_seq_reg + index[WIDTH-1:0]);
        end
      end
      assert (occupancy == in_flight_reg);
      assert (occupancy <= FULL);
      assert (unread <= FULL);
      assert (m_count <= QUEUE);
      assert (wait_reg < WAIT_LIMIT);
    end
  end

`else
  // ==========================================================================
  // Concurrent form for simulation
  // ==========================================================================
  reader_pops_queued :
  assume property (@(posedge clk) disable iff (!checking) pop <= m_count);

  writer_leaves_room :
  assume property (@(posedge clk) disable iff (!checking) s_valid |->
      (unread <= UNREAD_LIMIT) && ((occupancy < FULL) || (pop != 2'd0)));

  genvar slot;
  generate
    for (slot = 0; slot < QUEUE; slot = slot + 1) begin : g_order
      wire [WIDTH-1:0] expected = out_seq_reg + slot;

      queue_in_order :
      assert property (@(posedge clk) disable iff (!checking)
          (slot < m_count) |-> (m_queue[slot*WIDTH+:WIDTH] == expected));
    end
  endgenerate

  occupancy_counts_entries :
  assert property (@(posedge clk) disable iff (!checking) occupancy == in_flight_reg);

  occupancy_bounded :
  assert property (@(posedge clk) disable iff (!checking) occupancy <= FULL && unread <= FULL);

  queue_bounded :
  assert property (@(posedge clk) disable iff (!checking) m_count <= QUEUE);

  entry_reaches_queue :
  assert property (@(posedge clk) disable iff (!checking || !aresetn || flush)
      (in_flight_reg != 0) && (m_count == 0) |-> ##[1:WAIT_LIMIT] (m_count != 0) || flush);
`endif

endmodule
