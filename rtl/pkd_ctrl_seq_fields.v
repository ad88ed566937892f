// ============================================================================
// pkd_ctrl_seq_fields.v : acquisition sequencer registers
// ============================================================================
`include "pkd_defines.vh"

module pkd_ctrl_seq_fields (
    input wire clk,
    input wire presetn,

    // Register access
    input  wire [`PKD_APB_ADDR_W-3:0] word,
    input  wire                       write,
    input  wire [`PKD_APB_DATA_W-1:0] pwdata,
    output wire                       hit,
    output wire                       read_only,
    output wire [`PKD_APB_DATA_W-1:0] read_value,

    // Controls
    output wire        seq_enable,
    output wire        seq_restart_write,
    output wire [15:0] timeout_settle,
    output wire [15:0] timeout_cma,
    output wire [15:0] timeout_rde,
    output wire [15:0] timeout_fine,
    output wire [ 3:0] seq_alias_limit,

    // Status
    input wire        seq_shift_request,
    input wire [ 2:0] seq_state,
    input wire        seq_freq_done,
    input wire [ 3:0] seq_alias_fixes,
    input wire [15:0] seq_timer,
    input wire [ 9:0] seq_frame_timeout,
    input wire        agc_settled,
    input wire [ 2:0] cond_gear
);

  // ==========================================================================
  // Register words
  // ==========================================================================
  // SEQ_CTRL, SEQ_STATUS, the four timeouts, SEQ_TIMEOUT_FRAME and SEQ_ALIAS
  // from 0x030
  localparam WORDS = 8;
  localparam [`PKD_APB_ADDR_W-3:0] BASE = 10'h030;
  localparam [WORDS-1:0] READ_ONLY = 8'b0100_0010;

  localparam [31:0] RESET_TIMEOUT_SETTLE = 32'd40;
  localparam [31:0] RESET_TIMEOUT_CMA = 32'd192;
  localparam [31:0] RESET_TIMEOUT_RDE = 32'd160;
  localparam [31:0] RESET_TIMEOUT_FINE = 32'd96;
  localparam [31:0] RESET_ALIAS_LIMIT = 32'd4;

  localparam [31:0] MASK_SEQ_CTRL = 32'h0000_0001;
  localparam [31:0] MASK_TIMEOUT = 32'h0000_FFFF;
  localparam [31:0] MASK_ALIAS_LIMIT = 32'h0000_000F;

  localparam [WORDS*32-1:0] MASKS = {
    MASK_ALIAS_LIMIT,
    32'd0,
    MASK_TIMEOUT,
    MASK_TIMEOUT,
    MASK_TIMEOUT,
    MASK_TIMEOUT,
    32'd0,
    MASK_SEQ_CTRL
  };
  localparam [WORDS*32-1:0] RESETS = {
    RESET_ALIAS_LIMIT,
    32'd0,
    RESET_TIMEOUT_FINE,
    RESET_TIMEOUT_RDE,
    RESET_TIMEOUT_CMA,
    RESET_TIMEOUT_SETTLE,
    32'd0,
    32'd0
  };

  wire [31:0] status_seq = {
    seq_timer,
    1'b0,
    cond_gear,
    seq_alias_fixes,
    1'b0,
    agc_settled,
    seq_shift_request,
    seq_freq_done,
    1'b0,
    seq_state
  };

  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORDS*32-1:0] value;
  wire [WORDS-1:0] written;
  wire [31:0] seq_ctrl_word;
  wire [31:0] alias_limit_word;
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
      .status    ({32'd0, 22'd0, seq_frame_timeout, 128'd0, status_seq, 32'd0}),
      .value     (value),
      .written   (written)
  );

  // A SEQ_CTRL write with ENABLE and RESTART restarts the sequencer
  reg restart_write_reg;

  always @(posedge clk) begin
    if (!presetn) begin
      restart_write_reg <= 1'b0;
    end else begin
      restart_write_reg <= written[0] && pwdata[0] && pwdata[1];
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign seq_ctrl_word     = value[0*32+:32];
  assign alias_limit_word  = value[7*32+:32];

  assign seq_enable        = seq_ctrl_word[0];
  assign seq_restart_write = restart_write_reg;
  assign timeout_settle    = value[2*32+:16];
  assign timeout_cma       = value[3*32+:16];
  assign timeout_rde       = value[4*32+:16];
  assign timeout_fine      = value[5*32+:16];
  assign seq_alias_limit   = alias_limit_word[3:0];

endmodule
