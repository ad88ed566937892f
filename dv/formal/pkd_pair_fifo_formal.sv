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
  wire [      WIDTH-1:0] in_seq;

  pkd_pair_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .QUEUE(QUEUE)
  ) dut (
      .clk      (clk),
      .aresetn  (aresetn),
      .flush    (flush),
      .s_valid  (s_valid),
      .s_data   (in_seq),
      .m_queue  (m_queue),
      .m_count  (m_count),
      .pop      (pop),
      .occupancy(occupancy),
      .unread   (unread)
  );

  // ==========================================================================
  // Entry numbers
  // ==========================================================================
  wire [ WIDTH-1:0] out_seq;
  wire [ PTR_W-1:0] in_flight;
  wire [WAIT_W-1:0] wait_count;
  wire              first;
  wire              checking;

  pkd_fifo_track_formal #(
      .WIDTH  (WIDTH),
      .COUNT_W(PTR_W),
      .POP_W  (2),
      .WAIT_W (WAIT_W)
  ) track (
      .clk       (clk),
      .aresetn   (aresetn),
      .flush     (flush),
      .accept    (s_valid && !flush),
      .pop       (pop),
      .present   (m_count != 3'd0),
      .in_seq    (in_seq),
      .out_seq   (out_seq),
      .in_flight (in_flight),
      .wait_count(wait_count),
      .first     (first),
      .checking  (checking)
  );

  // ==========================================================================
  // Writer and reader rules of the store
  // ==========================================================================
  // The proof takes immediate forms only. Simulation samples the concurrent
  // forms below instead, because an immediate check in a combinational block
  // also sees the values between two register updates of one clock edge.
`ifdef FORMAL
  always @* begin
    if (first) begin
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
          assert (m_queue[index*WIDTH+:WIDTH] == out_seq + index[WIDTH-1:0]);
        end
      end
      assert (occupancy == in_flight);
      assert (occupancy <= FULL);
      assert (unread <= FULL);
      assert (m_count <= QUEUE);
      assert (wait_count < WAIT_LIMIT);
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
      wire [WIDTH-1:0] expected = out_seq + slot;

      queue_in_order :
      assert property (@(posedge clk) disable iff (!checking)
          (slot < m_count) |-> (m_queue[slot*WIDTH+:WIDTH] == expected));
    end
  endgenerate

  occupancy_counts_entries :
  assert property (@(posedge clk) disable iff (!checking) occupancy == in_flight);

  occupancy_bounded :
  assert property (@(posedge clk) disable iff (!checking) occupancy <= FULL && unread <= FULL);

  queue_bounded :
  assert property (@(posedge clk) disable iff (!checking) m_count <= QUEUE);

  entry_reaches_queue :
  assert property (@(posedge clk) disable iff (!checking || !aresetn || flush)
      (in_flight != 0) && (m_count == 0) |-> ##[1:WAIT_LIMIT] (m_count != 0) || flush);
`endif

endmodule
