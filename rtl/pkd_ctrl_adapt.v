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
    output reg                        hit,
    output reg                        read_only,
    output reg  [`PKD_APB_DATA_W-1:0] read_value,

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
  // Register offsets, reset values and masks
  // ==========================================================================
  localparam ADDR_W = `PKD_APB_ADDR_W - 2;
  localparam [ADDR_W-1:0] ADDR_EQ_CTRL = 10'h040;
  localparam [ADDR_W-1:0] ADDR_EQ_STEP = 10'h041;
  localparam [ADDR_W-1:0] ADDR_EQ_BLOCK = 10'h042;
  localparam [ADDR_W-1:0] ADDR_EQ_SING = 10'h043;
  localparam [ADDR_W-1:0] ADDR_EQ_STATUS = 10'h044;
  localparam [ADDR_W-1:0] ADDR_EQ_CONV = 10'h045;
  localparam [ADDR_W-1:0] ADDR_EQ_CONV_STATUS = 10'h046;
  localparam [ADDR_W-1:0] ADDR_EQ_DD = 10'h047;

  localparam [31:0] RESET_EQ_CTRL = 32'h0000_0000;
  localparam [31:0] RESET_EQ_STEP = 32'h0208_0504;
  localparam [31:0] RESET_EQ_BLOCK = 32'h0000_000F;
  localparam [31:0] RESET_EQ_SING = 32'h0000_8083;
  localparam [31:0] RESET_EQ_CONV = 32'h0004_5407;
  localparam [31:0] RESET_EQ_DD = 32'h0001_060C;

  localparam [31:0] MASK_EQ_CTRL = 32'h0000_0013;
  localparam [31:0] MASK_EQ_STEP = 32'h031F_1F1F;
  localparam [31:0] MASK_EQ_BLOCK = 32'h0000_03FF;
  localparam [31:0] MASK_EQ_SING = 32'h0000_FFF3;
  localparam [31:0] MASK_EQ_CONV = 32'h000F_FF0F;
  localparam [31:0] MASK_EQ_DD = 32'h00FF_1F3F;

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg  [31:0] eq_ctrl_reg;
  reg  [31:0] eq_step_reg;
  reg  [31:0] eq_block_reg;
  reg  [31:0] eq_sing_reg;
  reg  [31:0] eq_conv_reg;
  reg  [31:0] eq_dd_reg;

  always @(posedge clk) begin
    if (!presetn) begin
      eq_ctrl_reg  <= RESET_EQ_CTRL;
      eq_step_reg  <= RESET_EQ_STEP;
      eq_block_reg <= RESET_EQ_BLOCK;
      eq_sing_reg  <= RESET_EQ_SING;
      eq_conv_reg  <= RESET_EQ_CONV;
      eq_dd_reg    <= RESET_EQ_DD;
    end else if (write) begin
      case (word)
        ADDR_EQ_CTRL:  eq_ctrl_reg <= pwdata & MASK_EQ_CTRL;
        ADDR_EQ_STEP:  eq_step_reg <= pwdata & MASK_EQ_STEP;
        ADDR_EQ_BLOCK: eq_block_reg <= pwdata & MASK_EQ_BLOCK;
        ADDR_EQ_SING:  eq_sing_reg <= pwdata & MASK_EQ_SING;
        ADDR_EQ_CONV:  eq_conv_reg <= pwdata & MASK_EQ_CONV;
        ADDR_EQ_DD:    eq_dd_reg <= pwdata & MASK_EQ_DD;
        default:       ;
      endcase
    end
  end

  // ==========================================================================
  // Read decode
  // ==========================================================================
  // Datapath status reads as zero while the datapath is in reset
  wire [31:0] status_eq = aresetn ? eq_status : 32'd0;
  wire [31:0] status_conv = aresetn ? eq_conv_status : 32'd0;

  always @* begin
    hit        = 1'b1;
    read_only  = 1'b0;
    read_value = 32'd0;
    case (word)
      ADDR_EQ_CTRL:  read_value = eq_ctrl_reg;
      ADDR_EQ_STEP:  read_value = eq_step_reg;
      ADDR_EQ_BLOCK: read_value = eq_block_reg;
      ADDR_EQ_SING:  read_value = eq_sing_reg;
      ADDR_EQ_CONV:  read_value = eq_conv_reg;
      ADDR_EQ_DD:    read_value = eq_dd_reg;
      ADDR_EQ_STATUS: begin
        read_only  = 1'b1;
        read_value = status_eq;
      end
      ADDR_EQ_CONV_STATUS: begin
        read_only  = 1'b1;
        read_value = status_conv;
      end
      default:       hit = 1'b0;
    endcase
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign eq_ctrl  = eq_ctrl_reg[`PKD_EQ_CTRL_W-1:0];
  assign eq_step  = eq_step_reg[`PKD_EQ_STEP_W-1:0];
  assign eq_block = eq_block_reg[`PKD_EQ_BLOCK_W-1:0];
  assign eq_sing  = eq_sing_reg[`PKD_EQ_SING_W-1:0];
  assign eq_conv  = eq_conv_reg[`PKD_EQ_CONV_W-1:0];

  assign eq_dd_track     = eq_dd_reg[12:8];
  assign eq_dd_ref_scale = eq_dd_reg[5:0];
  assign eq_dd_settle    = eq_dd_reg[23:16];

endmodule
