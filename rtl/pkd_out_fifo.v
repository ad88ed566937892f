// ============================================================================
// pkd_out_fifo.v : output FIFO on two one-port banks
// ============================================================================
`include "pkd_defines.vh"

module pkd_out_fifo #(
    parameter WIDTH = 64,
    parameter DEPTH = 16
) (
    input  wire             clk,
    input  wire             aresetn,
    input  wire             s_valid,
    input  wire [WIDTH-1:0] s_data,
    output wire [      4:0] count,
    output wire             m_valid,
    output wire [WIDTH-1:0] m_data,
    input  wire             m_ready
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  // DEPTH is a power of two from 4 to 16, so count fits its five bits.
  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = 5;
  localparam BANK_DEPTH = DEPTH / 2;
  localparam BANK_ADDR_W = PTR_W - 1;

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------
  // count covers every accepted beat that has not left on m, wherever it is.
  reg  [COUNT_W-1:0] count_reg;
  wire               pop = m_valid && m_ready;

  always @(posedge clk) begin
    if (!aresetn) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, s_valid} - {{(COUNT_W - 1) {1'b0}}, pop};
    end
  end

  // --------------------------------------------------------------------------
  // Write register
  // --------------------------------------------------------------------------
  reg             write_pending_reg;
  reg [WIDTH-1:0] write_data_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      write_pending_reg <= 1'b0;
    end else begin
      write_pending_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    write_data_reg <= s_data;
  end

  // --------------------------------------------------------------------------
  // Pointers and bank arbitration
  // --------------------------------------------------------------------------
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [COUNT_W-1:0] stored_reg;

  // Beats held after the RAM: in flight from a read, on m and in the skid
  reg read_inflight_reg;
  reg read_bank_reg;
  reg out_valid_reg;
  reg skid_valid_reg;

  wire write_bank = write_ptr_reg[0];
  wire read_bank = read_ptr_reg[0];

  // A read must leave room for its beat, counting the one that leaves now.
  wire [        1:0] held = {1'b0, read_inflight_reg} + {1'b0, out_valid_reg} +
      {1'b0, skid_valid_reg} - {1'b0, pop};
  wire read_wanted = (stored_reg != {COUNT_W{1'b0}}) && (held < 2'd2);

  // A write goes first when both need the same bank, and the read then
  // follows in the next cycle on the other bank's turn.
  wire read_issue = read_wanted && !(write_pending_reg && (write_bank == read_bank));

  always @(posedge clk) begin
    if (!aresetn) begin
      write_ptr_reg     <= {PTR_W{1'b0}};
      read_ptr_reg      <= {PTR_W{1'b0}};
      stored_reg        <= {COUNT_W{1'b0}};
      read_inflight_reg <= 1'b0;
      read_bank_reg     <= 1'b0;
    end else begin
      if (write_pending_reg) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (read_issue) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      stored_reg <= stored_reg + {{(COUNT_W - 1) {1'b0}}, write_pending_reg} -
          {{(COUNT_W - 1) {1'b0}}, read_issue};
      read_inflight_reg <= read_issue;
      read_bank_reg <= read_bank;
    end
  end

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  wire [WIDTH-1:0] bank_rdata[0:1];

  genvar bank;

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire bank_write = write_pending_reg && (write_bank == bank);
      wire bank_read = read_issue && (read_bank == bank);
      wire [BANK_ADDR_W-1:0] bank_addr = bank_write ? write_ptr_reg[PTR_W-1:1] :
          read_ptr_reg[PTR_W-1:1];

      pkd_ram_sp #(
          .WIDTH(WIDTH),
          .DEPTH(BANK_DEPTH)
      ) u_ram (
          .clk  (clk),
          .ce   (bank_write || bank_read),
          .we   (bank_write),
          .addr (bank_addr),
          .wdata(write_data_reg),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  wire [WIDTH-1:0] read_data = bank_rdata[read_bank_reg];

  // --------------------------------------------------------------------------
  // Output and skid registers
  // --------------------------------------------------------------------------
  reg [WIDTH-1:0] out_data_reg;
  reg [WIDTH-1:0] skid_data_reg;

  wire out_free = !out_valid_reg || m_ready;

  always @(posedge clk) begin
    if (!aresetn) begin
      out_valid_reg  <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else if (out_free) begin
      if (skid_valid_reg) begin
        out_valid_reg  <= 1'b1;
        skid_valid_reg <= read_inflight_reg;
      end else begin
        out_valid_reg  <= read_inflight_reg;
        skid_valid_reg <= 1'b0;
      end
    end else if (read_inflight_reg) begin
      skid_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (out_free) begin
      if (skid_valid_reg) begin
        out_data_reg <= skid_data_reg;
        if (read_inflight_reg) begin
          skid_data_reg <= read_data;
        end
      end else if (read_inflight_reg) begin
        out_data_reg <= read_data;
      end
    end else if (read_inflight_reg) begin
      skid_data_reg <= read_data;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign count   = count_reg;
  assign m_valid = out_valid_reg;
  assign m_data  = out_data_reg;

endmodule
