// ============================================================================
// pkd_ctrl_freq.v : frequency recovery and alias check registers
// ============================================================================
`include "pkd_defines.vh"

module pkd_ctrl_freq (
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

    // Controls
    output wire       freq_acquire,
    output wire       freq_loop,
    output wire       freq_alias,
    output wire [3:0] freq_kp,
    output wire [3:0] freq_ki,
    output wire [3:0] alias_length,
    output wire [3:0] alias_threshold,
    output wire       alias_step,
    output wire       alias_step_down,

    // Status
    input wire [23:0] nco_step,
    input wire        freq_acq_pending,
    input wire        freq_loop_active,
    input wire        freq_acq_done,
    input wire        alias_valid,
    input wire        alias_false,
    input wire        alias_down,
    input wire [15:0] alias_metric
);

  // ==========================================================================
  // Register words
  // ==========================================================================
  // FREQ_CTRL, FREQ_LOOP, FREQ_STATUS and ALIAS_STATUS from 0x03C
  localparam WORDS = 4;
  localparam [`PKD_APB_ADDR_W-3:0] BASE = 10'h03C;
  localparam [WORDS-1:0] READ_ONLY = 4'b1100;

  localparam [31:0] RESET_FREQ_CTRL = 32'h0000_2800;
  localparam [31:0] RESET_FREQ_LOOP = 32'h0000_0600;
  localparam [31:0] MASK_FREQ_CTRL = 32'h0000_FF27;
  localparam [31:0] MASK_FREQ_LOOP = 32'h0000_0F0F;
  localparam FREQ_STEP_ALIAS = 4;

  // ==========================================================================
  // Status
  // ==========================================================================
  // Counts and the last verdict follow the datapath reset.
  reg [ 3:0] acq_count_reg;
  reg [ 7:0] alias_verdicts_reg;
  reg        alias_false_reg;
  reg        alias_down_reg;
  reg [15:0] alias_metric_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      acq_count_reg      <= 4'd0;
      alias_verdicts_reg <= 8'd0;
      alias_false_reg    <= 1'b0;
      alias_down_reg     <= 1'b0;
      alias_metric_reg   <= 16'd0;
    end else begin
      if (freq_acq_done) begin
        acq_count_reg <= acq_count_reg + 1'b1;
      end
      if (alias_valid) begin
        alias_verdicts_reg <= alias_verdicts_reg + 1'b1;
        alias_false_reg    <= alias_false;
        alias_down_reg     <= alias_down;
        alias_metric_reg   <= alias_metric;
      end
    end
  end

  wire [31:0] status_freq = aresetn ?
      {acq_count_reg, 2'd0, freq_loop_active, freq_acq_pending, nco_step} : 32'd0;
  wire [31:0] status_alias = aresetn ?
      {alias_metric_reg, alias_verdicts_reg, 6'd0, alias_down_reg, alias_false_reg} : 32'd0;

  // ==========================================================================
  // Control registers
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORDS*32-1:0] value;
  wire [WORDS-1:0] written;
  wire [31:0] freq_ctrl_word;
  wire [31:0] freq_loop_word;
  /* verilator lint_on UNUSEDSIGNAL */

  pkd_ctrl_block #(
      .WORDS    (WORDS),
      .BASE     (BASE),
      .READ_ONLY(READ_ONLY),
      .MASKS    ({64'd0, MASK_FREQ_LOOP, MASK_FREQ_CTRL}),
      .RESETS   ({64'd0, RESET_FREQ_LOOP, RESET_FREQ_CTRL})
  ) u_block (
      .clk       (clk),
      .presetn   (presetn),
      .word      (word),
      .write     (write),
      .pwdata    (pwdata),
      .hit       (hit),
      .read_only (read_only),
      .read_value(read_value),
      .status    ({status_alias, status_freq, 64'd0}),
      .value     (value),
      .written   (written)
  );

  // A FREQ_CTRL write with STEP_ALIAS set gives one alias step
  reg alias_step_reg;

  always @(posedge clk) begin
    if (!presetn) begin
      alias_step_reg <= 1'b0;
    end else begin
      alias_step_reg <= written[0] && pwdata[FREQ_STEP_ALIAS];
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign freq_ctrl_word  = value[0*32+:32];
  assign freq_loop_word  = value[1*32+:32];

  assign freq_acquire    = freq_ctrl_word[0];
  assign freq_loop       = freq_ctrl_word[1];
  assign freq_alias      = freq_ctrl_word[2];
  assign alias_step      = alias_step_reg;
  assign alias_step_down = freq_ctrl_word[5];
  assign alias_length    = freq_ctrl_word[11:8];
  assign alias_threshold = freq_ctrl_word[15:12];
  assign freq_kp         = freq_loop_word[3:0];
  assign freq_ki         = freq_loop_word[11:8];

endmodule
