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
    output wire                       hit,
    output wire                       read_only,
    output wire [`PKD_APB_DATA_W-1:0] read_value,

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
  // Register words
  // ==========================================================================
  // MON_CTRL, MON_SNR, MON_EVM_PILOT, MON_EVM_DATA, N0_ESTIMATE and MON_STATUS
  // from 0x048
  localparam WORDS = 6;
  localparam [`PKD_APB_ADDR_W-3:0] BASE = 10'h048;
  localparam [WORDS-1:0] READ_ONLY = 6'b11_1110;

  localparam [31:0] RESET_MON_CTRL = 32'h0000_0008;
  localparam [31:0] MASK_MON_CTRL = 32'h0000_010F;

  // Datapath status reads as zero while the datapath is in reset
  wire [        31:0] status_mon_snr = aresetn ? mon_snr : 32'd0;
  wire [        31:0] status_evm_pilot = aresetn ? mon_evm_pilot : 32'd0;
  wire [        31:0] status_evm_data = aresetn ? mon_evm_data : 32'd0;
  wire [        15:0] status_mon_count = aresetn ? mon_count : 16'd0;
  wire [        23:0] status_n0_estimate = aresetn ? n0_estimate : 24'd0;
  wire                status_n0_valid = aresetn && n0_estimate_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORDS*32-1:0] value;
  wire [   WORDS-1:0] written;
  wire [        31:0] mon_ctrl_word;
  /* verilator lint_on UNUSEDSIGNAL */

  pkd_ctrl_block #(
      .WORDS    (WORDS),
      .BASE     (BASE),
      .READ_ONLY(READ_ONLY),
      .MASKS    ({160'd0, MASK_MON_CTRL}),
      .RESETS   ({160'd0, RESET_MON_CTRL})
  ) u_block (
      .clk(clk),
      .presetn(presetn),
      .word(word),
      .write(write),
      .pwdata(pwdata),
      .hit(hit),
      .read_only(read_only),
      .read_value(read_value),
      .status({
        16'd0,
        status_mon_count,
        status_n0_valid,
        7'd0,
        status_n0_estimate,
        status_evm_data,
        status_evm_pilot,
        status_mon_snr,
        32'd0
      }),
      .value(value),
      .written(written)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign mon_ctrl_word = value[31:0];

  assign mon_avg_log2  = mon_ctrl_word[3:0];
  assign n0_feedback   = mon_ctrl_word[8];

endmodule
