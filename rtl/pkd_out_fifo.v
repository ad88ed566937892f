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
  localparam [2:0] HOLD_PLACES = 3'd3;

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
  // Entry and waiting registers
  // --------------------------------------------------------------------------
  // A beat moves to the waiting register when a read takes its bank, and is
  // always written from there in the next cycle.
  reg entry_valid_reg;
  reg [WIDTH-1:0] entry_data_reg;
  reg waiting_valid_reg;
  reg [WIDTH-1:0] waiting_data_reg;

  // --------------------------------------------------------------------------
  // Pointers and bank arbitration
  // --------------------------------------------------------------------------
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [COUNT_W-1:0] stored_reg;

  // Beats held after the RAM
  reg read_inflight_reg;
  reg read_bank_reg;
  reg out_valid_reg;
  reg [1:0] skid_count_reg;

  wire write_bank = write_ptr_reg[0];
  wire read_bank = read_ptr_reg[0];

  // All three places are taken only with a beat on m, so m_ready alone frees
  // one. This keeps m_ready off the adder and ahead of the bank enables.
  wire [2:0] held = {2'b00, read_inflight_reg} + {2'b00, out_valid_reg} + {1'b0, skid_count_reg};
  wire read_wanted = (stored_reg != {COUNT_W{1'b0}}) && ((held < HOLD_PLACES) || m_ready);

  wire bank_clash = read_wanted && (read_bank == write_bank);
  wire read_issue = read_wanted && !(waiting_valid_reg && (read_bank == write_bank));
  wire write_issue = waiting_valid_reg || (entry_valid_reg && !bank_clash);
  wire [WIDTH-1:0] write_data = waiting_valid_reg ? waiting_data_reg : entry_data_reg;
  wire waiting_load = entry_valid_reg && (waiting_valid_reg || bank_clash);

  always @(posedge clk) begin
    if (!aresetn) begin
      entry_valid_reg   <= 1'b0;
      waiting_valid_reg <= 1'b0;
    end else begin
      entry_valid_reg   <= s_valid;
      waiting_valid_reg <= waiting_load;
    end
  end

  always @(posedge clk) begin
    entry_data_reg <= s_data;
    if (waiting_load) begin
      waiting_data_reg <= entry_data_reg;
    end
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      write_ptr_reg     <= {PTR_W{1'b0}};
      read_ptr_reg      <= {PTR_W{1'b0}};
      stored_reg        <= {COUNT_W{1'b0}};
      read_inflight_reg <= 1'b0;
      read_bank_reg     <= 1'b0;
    end else begin
      if (write_issue) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (read_issue) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      stored_reg <= stored_reg + {{(COUNT_W - 1) {1'b0}}, write_issue} -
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
      wire bank_write = write_issue && (write_bank == bank);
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
          .wdata(write_data),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  wire [WIDTH-1:0] read_data = bank_rdata[read_bank_reg];

  // --------------------------------------------------------------------------
  // Output and skid registers
  // --------------------------------------------------------------------------
  reg [WIDTH-1:0] out_data_reg;
  reg [WIDTH-1:0] skid_head_reg;
  reg [WIDTH-1:0] skid_tail_reg;

  wire out_free = !out_valid_reg || m_ready;
  wire skid_to_out = out_free && (skid_count_reg != 2'd0);
  wire read_to_out = out_free && (skid_count_reg == 2'd0) && read_inflight_reg;
  wire read_to_skid = read_inflight_reg && !read_to_out;

  // The read beat lands behind the skid beats that stay
  wire read_to_tail = (skid_count_reg == 2'd2) || ((skid_count_reg == 2'd1) && !skid_to_out);

  always @(posedge clk) begin
    if (!aresetn) begin
      out_valid_reg  <= 1'b0;
      skid_count_reg <= 2'd0;
    end else begin
      if (out_free) begin
        out_valid_reg <= skid_to_out || read_to_out;
      end
      skid_count_reg <= skid_count_reg - {1'b0, skid_to_out} + {1'b0, read_to_skid};
    end
  end

  always @(posedge clk) begin
    if (skid_to_out) begin
      out_data_reg <= skid_head_reg;
    end else if (read_to_out) begin
      out_data_reg <= read_data;
    end

    if (read_to_skid && !read_to_tail) begin
      skid_head_reg <= read_data;
    end else if (skid_to_out) begin
      skid_head_reg <= skid_tail_reg;
    end

    if (read_to_skid && read_to_tail) begin
      skid_tail_reg <= read_data;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign count   = count_reg;
  assign m_valid = out_valid_reg;
  assign m_data  = out_data_reg;

endmodule
