// ============================================================================
// pkd_ram_bench.v : RAM wrapper tilings of the block
// ============================================================================
`include "pkd_defines.vh"

module pkd_ram_bench #(
    parameter WIDE_W = 2 * (48 * 16 + `PKD_TAG_W + `PKD_PHASE_W + 1 + `PKD_EQ_REG_W)
) (
    input  wire                 clk,
    input  wire                 ce,
    input  wire                 we,
    input  wire [       7:0] addr,
    input  wire [WIDE_W-1:0] wdata,
    output wire [WIDE_W-1:0] rdata_row_lanes4,
    output wire [WIDE_W-1:0] rdata_row_lanes16,
    output wire [WIDE_W-1:0] rdata_record_lanes4,
    output wire [WIDE_W-1:0] rdata_record_lanes16,
    output wire [WIDE_W-1:0] rdata_train_lanes4,
    output wire [WIDE_W-1:0] rdata_train_lanes16,
    output wire [WIDE_W-1:0] rdata_entry_lanes16,
    output wire [WIDE_W-1:0] rdata_deep,
    output wire              macro_build
);

  // --------------------------------------------------------------------------
  // Tilings
  // --------------------------------------------------------------------------
  // Words of the block's RAMs over 4,096 bits at LANES = 4 and 16, and one
  // array deeper than a macro, which no unit of the block has, for the row
  // select.
  localparam ROW_EXTRA_W = `PKD_TAG_W + `PKD_PHASE_W + 1 + `PKD_EQ_REG_W;
  localparam ROW_LANES4_W = 2 * (48 * 4 + ROW_EXTRA_W);
  localparam ROW_LANES16_W = 2 * (48 * 16 + ROW_EXTRA_W);
  localparam ROW_DEPTH = `PKD_STORE_BEATS / 2;
  localparam RECORD_W = 2 * `PKD_REC_W;
  localparam RECORD_LANES4_DEPTH = `PKD_STORE_BEATS / 4;
  localparam RECORD_LANES16_DEPTH = `PKD_STORE_BEATS / 2;
  localparam TRAIN_LANES4_W = `PKD_POLS * 4 * `PKD_SYM_CPX_W;
  localparam TRAIN_LANES4_DEPTH = 32;
  localparam TRAIN_LANES16_W = `PKD_POLS * 16 * `PKD_SYM_CPX_W;
  localparam TRAIN_LANES16_DEPTH = 8;
  localparam ENTRY_LANES16_W = 80 * 16 + `PKD_TUSER_W + 1;
  localparam ENTRY_DEPTH = 8;
  localparam DEEP_W = 300;
  localparam DEEP_DEPTH = 256;

  wire [ROW_LANES4_W-1:0] row_lanes4;
  wire [ROW_LANES16_W-1:0] row_lanes16;
  wire [RECORD_W-1:0] record_lanes4;
  wire [RECORD_W-1:0] record_lanes16;
  wire [TRAIN_LANES4_W-1:0] train_lanes4;
  wire [TRAIN_LANES16_W-1:0] train_lanes16;
  wire [ENTRY_LANES16_W-1:0] entry_lanes16;
  wire [DEEP_W-1:0] deep;

  pkd_ram_sp #(
      .WIDTH(ROW_LANES4_W),
      .DEPTH(ROW_DEPTH)
  ) u_row_lanes4 (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr[5:0]),
      .wdata(wdata[ROW_LANES4_W-1:0]),
      .rdata(row_lanes4)
  );

  pkd_ram_sp #(
      .WIDTH(ROW_LANES16_W),
      .DEPTH(ROW_DEPTH)
  ) u_row_lanes16 (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr[5:0]),
      .wdata(wdata[ROW_LANES16_W-1:0]),
      .rdata(row_lanes16)
  );

  pkd_ram_sp #(
      .WIDTH(RECORD_W),
      .DEPTH(RECORD_LANES4_DEPTH)
  ) u_record_lanes4 (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr[4:0]),
      .wdata(wdata[RECORD_W-1:0]),
      .rdata(record_lanes4)
  );

  pkd_ram_sp #(
      .WIDTH(RECORD_W),
      .DEPTH(RECORD_LANES16_DEPTH)
  ) u_record_lanes16 (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr[5:0]),
      .wdata(wdata[RECORD_W-1:0]),
      .rdata(record_lanes16)
  );

  pkd_ram_sp #(
      .WIDTH(TRAIN_LANES4_W),
      .DEPTH(TRAIN_LANES4_DEPTH)
  ) u_train_lanes4 (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr[4:0]),
      .wdata(wdata[TRAIN_LANES4_W-1:0]),
      .rdata(train_lanes4)
  );

  pkd_ram_sp #(
      .WIDTH(TRAIN_LANES16_W),
      .DEPTH(TRAIN_LANES16_DEPTH)
  ) u_train_lanes16 (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr[2:0]),
      .wdata(wdata[TRAIN_LANES16_W-1:0]),
      .rdata(train_lanes16)
  );

  pkd_ram_sp #(
      .WIDTH(ENTRY_LANES16_W),
      .DEPTH(ENTRY_DEPTH)
  ) u_entry_lanes16 (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr[2:0]),
      .wdata(wdata[ENTRY_LANES16_W-1:0]),
      .rdata(entry_lanes16)
  );

  pkd_ram_sp #(
      .WIDTH(DEEP_W),
      .DEPTH(DEEP_DEPTH)
  ) u_deep (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata[DEEP_W-1:0]),
      .rdata(deep)
  );

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
`ifdef PKD_RAM_MACROS
  assign macro_build = 1'b1;
`else
  assign macro_build = 1'b0;
`endif

  assign rdata_row_lanes4     = {{(WIDE_W - ROW_LANES4_W) {1'b0}}, row_lanes4};
  assign rdata_row_lanes16    = row_lanes16;
  assign rdata_record_lanes4  = {{(WIDE_W - RECORD_W) {1'b0}}, record_lanes4};
  assign rdata_record_lanes16 = {{(WIDE_W - RECORD_W) {1'b0}}, record_lanes16};
  assign rdata_train_lanes4   = {{(WIDE_W - TRAIN_LANES4_W) {1'b0}}, train_lanes4};
  assign rdata_train_lanes16  = {{(WIDE_W - TRAIN_LANES16_W) {1'b0}}, train_lanes16};
  assign rdata_entry_lanes16  = {{(WIDE_W - ENTRY_LANES16_W) {1'b0}}, entry_lanes16};
  assign rdata_deep           = {{(WIDE_W - DEEP_W) {1'b0}}, deep};

endmodule
