// ============================================================================
// pkd_ctrl_adapt.v : equalizer adaptation registers
// ============================================================================
`include "pkd_defines.vh"

module pkd_ctrl_adapt (
    input wire clk,
    input wire aresetn,
    input wire presetn,

    // Register access
    input  wire [`PKD_APB_ADDR_W-3:0] word,
    input  wire                       write,
    input  wire [`PKD_APB_DATA_W-1:0] pwdata,
    output wire                       hit,
    output wire                       read_only,
    output wire [`PKD_APB_DATA_W-1:0] read_value,

    // Equalizer adaptation
    output wire [ `PKD_EQ_CTRL_W-1:0] eq_ctrl,
    output wire [ `PKD_EQ_STEP_W-1:0] eq_step,
    output wire [`PKD_EQ_BLOCK_W-1:0] eq_block,
    output wire [ `PKD_EQ_SING_W-1:0] eq_sing,
    output wire [                4:0] eq_dd_track,
    output wire [                5:0] eq_dd_ref_scale,
    output wire [                7:0] eq_dd_settle,
    input  wire [               31:0] eq_status,
    output wire [ `PKD_EQ_CONV_W-1:0] eq_conv,
    input  wire [               31:0] eq_conv_status
);

  // ==========================================================================
  // Register words
  // ==========================================================================
  // EQ_CTRL, EQ_STEP, EQ_BLOCK, EQ_SING, EQ_STATUS, EQ_CONV, EQ_CONV_STATUS
  // and EQ_DD from 0x040
  localparam WORDS = 8;
  localparam [`PKD_APB_ADDR_W-3:0] BASE = 10'h040;
  localparam [WORDS-1:0] READ_ONLY = 8'b0101_0000;

  localparam [31:0] RESET_EQ_CTRL = 32'h0000_0000;
  localparam [31:0] RESET_EQ_STEP = 32'h0208_0504;
  localparam [31:0] RESET_EQ_BLOCK = 32'h0000_000F;
  localparam [31:0] RESET_EQ_SING = 32'h0000_8083;
  localparam [31:0] RESET_EQ_CONV = 32'h5E44_5407;
  localparam [31:0] RESET_EQ_DD = 32'h0001_060C;

  localparam [31:0] MASK_EQ_CTRL = 32'h0000_0013;
  localparam [31:0] MASK_EQ_STEP = 32'h031F_1F1F;
  localparam [31:0] MASK_EQ_BLOCK = 32'h0000_03FF;
  localparam [31:0] MASK_EQ_SING = 32'h0000_FFF3;
  localparam [31:0] MASK_EQ_CONV = 32'hFF7F_FF0F;
  localparam [31:0] MASK_EQ_DD = 32'h00FF_1F3F;

  localparam [WORDS*32-1:0] MASKS = {
    MASK_EQ_DD, 32'd0, MASK_EQ_CONV, 32'd0, MASK_EQ_SING, MASK_EQ_BLOCK, MASK_EQ_STEP, MASK_EQ_CTRL
  };
  localparam [WORDS*32-1:0] RESETS = {
    RESET_EQ_DD,
    32'd0,
    RESET_EQ_CONV,
    32'd0,
    RESET_EQ_SING,
    RESET_EQ_BLOCK,
    RESET_EQ_STEP,
    RESET_EQ_CTRL
  };

  // Datapath status reads as zero while the datapath is in reset
  wire [        31:0] status_eq = aresetn ? eq_status : 32'd0;
  wire [        31:0] status_conv = aresetn ? eq_conv_status : 32'd0;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORDS*32-1:0] value;
  wire [   WORDS-1:0] written;
  wire [        31:0] eq_ctrl_word;
  wire [        31:0] eq_step_word;
  wire [        31:0] eq_block_word;
  wire [        31:0] eq_sing_word;
  wire [        31:0] eq_conv_word;
  wire [        31:0] eq_dd_word;
  /* verilator lint_on UNUSEDSIGNAL */

  pkd_ctrl_block #(
      .WORDS    (WORDS),
      .BASE     (BASE),
      .READ_ONLY(READ_ONLY),
      .MASKS    (MASKS),
      .RESETS   (RESETS)
  ) u_block (
      .clk       (clk),
      .presetn   (presetn),
      .word      (word),
      .write     (write),
      .pwdata    (pwdata),
      .hit       (hit),
      .read_only (read_only),
      .read_value(read_value),
      .status    ({32'd0, status_conv, 32'd0, status_eq, 128'd0}),
      .value     (value),
      .written   (written)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign eq_ctrl_word    = value[0*32+:32];
  assign eq_step_word    = value[1*32+:32];
  assign eq_block_word   = value[2*32+:32];
  assign eq_sing_word    = value[3*32+:32];
  assign eq_conv_word    = value[5*32+:32];
  assign eq_dd_word      = value[7*32+:32];

  assign eq_ctrl         = eq_ctrl_word[`PKD_EQ_CTRL_W-1:0];
  assign eq_step         = eq_step_word[`PKD_EQ_STEP_W-1:0];
  assign eq_block        = eq_block_word[`PKD_EQ_BLOCK_W-1:0];
  assign eq_sing         = eq_sing_word[`PKD_EQ_SING_W-1:0];
  assign eq_conv         = eq_conv_word[`PKD_EQ_CONV_W-1:0];

  assign eq_dd_track     = eq_dd_word[12:8];
  assign eq_dd_ref_scale = eq_dd_word[5:0];
  assign eq_dd_settle    = eq_dd_word[23:16];

endmodule
