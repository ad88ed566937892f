// ============================================================================
// pkd_ctrl_timing.v : timing loop registers
// ============================================================================
`include "pkd_defines.vh"

module pkd_ctrl_timing (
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

    // Timing loop
    output wire        tim_enable,
    output wire [ 4:0] tim_kp_shift,
    output wire [ 4:0] tim_ki_shift,
    input  wire        tim_lock,
    input  wire [15:0] tim_integral
);

  // ==========================================================================
  // Register words
  // ==========================================================================
  // TIM_LOOP at 0x038 and TIM_STATUS at 0x039
  localparam WORDS = 2;
  localparam [`PKD_APB_ADDR_W-3:0] BASE = 10'h038;
  localparam [WORDS-1:0] READ_ONLY = 2'b10;

  localparam [31:0] RESET_TIM_LOOP = 32'h000D_0100;
  localparam [31:0] MASK_TIM_LOOP = 32'h001F_1F01;

  // Datapath status reads as zero while the datapath is in reset
  wire                status_tim_lock = aresetn && tim_lock;
  wire [        15:0] status_tim_integral = aresetn ? tim_integral : 16'd0;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORDS*32-1:0] value;
  wire [   WORDS-1:0] written;
  wire [        31:0] tim_loop_word;
  /* verilator lint_on UNUSEDSIGNAL */

  pkd_ctrl_block #(
      .WORDS    (WORDS),
      .BASE     (BASE),
      .READ_ONLY(READ_ONLY),
      .MASKS    ({32'd0, MASK_TIM_LOOP}),
      .RESETS   ({32'd0, RESET_TIM_LOOP})
  ) u_block (
      .clk       (clk),
      .presetn   (presetn),
      .word      (word),
      .write     (write),
      .pwdata    (pwdata),
      .hit       (hit),
      .read_only (read_only),
      .read_value(read_value),
      .status    ({status_tim_integral, 15'd0, status_tim_lock, 32'd0}),
      .value     (value),
      .written   (written)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign tim_loop_word = value[31:0];

  assign tim_enable    = tim_loop_word[0];
  assign tim_kp_shift  = tim_loop_word[12:8];
  assign tim_ki_shift  = tim_loop_word[20:16];

endmodule
