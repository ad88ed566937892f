// ============================================================================
// pkd_fifo_track_formal.sv : entry numbers and waits of a FIFO proof
// ============================================================================
module pkd_fifo_track_formal #(
    parameter WIDTH = 4,
    parameter COUNT_W = 5,
    parameter POP_W = 1,
    parameter WAIT_W = 4
) (
    input  wire               clk,
    input  wire               aresetn,
    input  wire               flush,
    input  wire               accept,
    input  wire [  POP_W-1:0] pop,
    input  wire               present,
    output wire [  WIDTH-1:0] in_seq,
    output wire [  WIDTH-1:0] out_seq,
    output wire [COUNT_W-1:0] in_flight,
    output wire [ WAIT_W-1:0] wait_count,
    output wire               first,
    output wire               checking
);

  // ==========================================================================
  // Entry numbers and counts
  // ==========================================================================
  // Entries carry their own arrival number, so a lost, repeated or reordered
  // entry shows as a wrong number at the output. A FIFO never looks at its
  // data, so distinct numbers over every entry in flight are enough. A flush
  // drops every entry, and the next output is the next entry accepted.
  reg [  WIDTH-1:0] in_seq_reg;
  reg [  WIDTH-1:0] out_seq_reg;
  reg [COUNT_W-1:0] in_flight_reg;
  reg [ WAIT_W-1:0] wait_reg;
  reg               reset_done_reg = 1'b0;
  reg               first_reg = 1'b1;

  always @(posedge clk) begin
    first_reg <= 1'b0;
    if (!aresetn) begin
      reset_done_reg <= 1'b1;
      in_seq_reg     <= {WIDTH{1'b0}};
      out_seq_reg    <= {WIDTH{1'b0}};
      in_flight_reg  <= {COUNT_W{1'b0}};
      wait_reg       <= {WAIT_W{1'b0}};
    end else begin
      in_seq_reg <= in_seq_reg + {{(WIDTH - 1) {1'b0}}, accept};
      if (flush) begin
        out_seq_reg   <= in_seq_reg;
        in_flight_reg <= {COUNT_W{1'b0}};
      end else begin
        out_seq_reg <= out_seq_reg + {{(WIDTH - POP_W) {1'b0}}, pop};
        in_flight_reg <= in_flight_reg + {{(COUNT_W - 1) {1'b0}}, accept} -
            {{(COUNT_W - POP_W) {1'b0}}, pop};
      end
      if ((in_flight_reg != {COUNT_W{1'b0}}) && !present && !flush) begin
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

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign in_seq     = in_seq_reg;
  assign out_seq    = out_seq_reg;
  assign in_flight  = in_flight_reg;
  assign wait_count = wait_reg;
  assign first      = first_reg;
  assign checking   = checking_reg;

endmodule
