// ============================================================================
// pkd_ctrl_monitor.v : signal monitor registers
// ============================================================================
`include "pkd_defines.vh"

module pkd_ctrl_monitor (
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

    // Signal monitors
    output wire [ 3:0] mon_avg_log2,
    output wire        n0_feedback,
    input  wire [31:0] mon_snr,
    input  wire [31:0] mon_evm_pilot,
    input  wire [31:0] mon_evm_data,
    input  wire [15:0] mon_count,
    input  wire [23:0] n0_estimate,
    input  wire        n0_estimate_valid
);

  // ==========================================================================
  // Register offsets, reset value and mask
  // ==========================================================================
  localparam ADDR_W = `PKD_APB_ADDR_W - 2;
  localparam [ADDR_W-1:0] ADDR_MON_CTRL = 10'h048;
  localparam [ADDR_W-1:0] ADDR_MON_SNR = 10'h049;
  localparam [ADDR_W-1:0] ADDR_MON_EVM_PILOT = 10'h04A;
  localparam [ADDR_W-1:0] ADDR_MON_EVM_DATA = 10'h04B;
  localparam [ADDR_W-1:0] ADDR_N0_ESTIMATE = 10'h04C;
  localparam [ADDR_W-1:0] ADDR_MON_STATUS = 10'h04D;

  localparam [31:0] RESET_MON_CTRL = 32'h0000_0008;
  localparam [31:0] MASK_MON_CTRL = 32'h0000_010F;

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg [31:0] mon_ctrl_reg;

  always @(posedge clk) begin
    if (!presetn) begin
      mon_ctrl_reg <= RESET_MON_CTRL;
    end else if (write && (word == ADDR_MON_CTRL)) begin
      mon_ctrl_reg <= pwdata & MASK_MON_CTRL;
    end
  end

  // ==========================================================================
  // Read decode
  // ==========================================================================
  // Datapath status reads as zero while the datapath is in reset
  wire [31:0] status_mon_snr = aresetn ? mon_snr : 32'd0;
  wire [31:0] status_evm_pilot = aresetn ? mon_evm_pilot : 32'd0;
  wire [31:0] status_evm_data = aresetn ? mon_evm_data : 32'd0;
  wire [15:0] status_mon_count = aresetn ? mon_count : 16'd0;
  wire [23:0] status_n0_estimate = aresetn ? n0_estimate : 24'd0;
  wire        status_n0_valid = aresetn && n0_estimate_valid;

  always @* begin
    hit        = 1'b1;
    read_only  = 1'b1;
    read_value = 32'd0;
    case (word)
      ADDR_MON_CTRL: begin
        read_only  = 1'b0;
        read_value = mon_ctrl_reg;
      end
      ADDR_MON_SNR:       read_value = status_mon_snr;
      ADDR_MON_EVM_PILOT: read_value = status_evm_pilot;
      ADDR_MON_EVM_DATA:  read_value = status_evm_data;
      ADDR_N0_ESTIMATE:   read_value = {status_n0_valid, 7'd0, status_n0_estimate};
      ADDR_MON_STATUS:    read_value = {16'd0, status_mon_count};
      default: begin
        hit       = 1'b0;
        read_only = 1'b0;
      end
    endcase
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign mon_avg_log2 = mon_ctrl_reg[3:0];
  assign n0_feedback  = mon_ctrl_reg[8];

endmodule
