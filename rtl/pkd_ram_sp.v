// ============================================================================
// pkd_ram_sp.v : one-port RAM wrapper
// ============================================================================
`include "pkd_defines.vh"

module pkd_ram_sp #(
    parameter WIDTH = 32,
    parameter DEPTH = 64
) (
    input  wire                                         clk,
    input  wire                                         ce,
    input  wire                                         we,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] addr,
    input  wire [                            WIDTH-1:0] wdata,
    output wire [                            WIDTH-1:0] rdata
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam MACRO_WIDTH = 256;
  localparam MACRO_DEPTH = 64;
  localparam MACRO_ADDR_W = 6;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam PADDED_W = COLUMNS * MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam ROW_SLOTS = 1 << ROW_W;

`ifdef PKD_RAM_MACROS
  localparam ARRAY_BITS = WIDTH * DEPTH;
  localparam FLOP_LIMIT = 4096;
  localparam USE_MACROS = (ARRAY_BITS > FLOP_LIMIT) ? 1 : 0;
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS == 0) begin : g_array

      // ----------------------------------------------------------------------
      // Behavioural array
      // ----------------------------------------------------------------------
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (ce) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      assign rdata = rdata_reg;

    end else begin : g_macros

      // ----------------------------------------------------------------------
      // Macro tiling
      // ----------------------------------------------------------------------
      reg  [    PADDED_W-1:0] wdata_padded;
      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [       ROW_W-1:0] row_index;
      reg  [       ROW_W-1:0] row_read_reg;
      wire [    PADDED_W-1:0] row_rdata    [0:ROW_SLOTS-1];

      always @* begin
        wdata_padded = {PADDED_W{1'b0}};
        wdata_padded[WIDTH-1:0] = wdata;
      end

      if (ADDR_W > MACRO_ADDR_W) begin : g_deep
        assign macro_addr = addr[MACRO_ADDR_W-1:0];
        assign row_index  = addr[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_exact
        assign macro_addr = addr;
        assign row_index  = {ROW_W{1'b0}};
      end else begin : g_shallow
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign row_index  = {ROW_W{1'b0}};
      end

      // Row of the last read
      always @(posedge clk) begin
        if (ce && !we) begin
          row_read_reg <= row_index;
        end
      end

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_ce = ce && (row_index == row);
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      // Unused row slots read as zero, so the select never leaves the array
      for (row = ROWS; row < ROW_SLOTS; row = row + 1) begin : g_spare
        assign row_rdata[row] = {PADDED_W{1'b0}};
      end

      assign rdata = row_rdata[row_read_reg][WIDTH-1:0];

    end
  endgenerate

endmodule
