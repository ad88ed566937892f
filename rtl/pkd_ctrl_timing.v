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
    output reg                        hit,
    output reg                        read_only,
    output reg  [`PKD_APB_DATA_W-1:0] read_value,

    // Timing loop
    output wire        tim_enable,
    output wire [ 4:0] tim_kp_shift,
    output wire [ 4:0] tim_ki_shift,
    input  wire        tim_lock,
    input  wire [15:0] tim_integral
);

  // ==========================================================================
  // Register offsets, reset value and mask
  // ==========================================================================
  localparam ADDR_W = `PKD_APB_ADDR_W - 2;
  localparam [ADDR_W-1:0] ADDR_TIM_LOOP = 10'h038;
  localparam [ADDR_W-1:0] ADDR_TIM_STATUS = 10'h039;

  localparam [31:0] RESET_TIM_LOOP = 32'h000D_0100;
  localparam [31:0] MASK_TIM_LOOP = 32'h001F_1F01;

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg [31:0] tim_loop_reg;

  // Datapath status reads as zero while the datapath is in reset
  wire        status_tim_lock = aresetn && tim_lock;
  wire [15:0] status_tim_integral = aresetn ? tim_integral : 16'd0;

  always @* begin
    hit        = 1'b1;
    read_only  = 1'b0;
    read_value = 32'd0;
    case (word)
      ADDR_TIM_LOOP: read_value = tim_loop_reg;
      ADDR_TIM_STATUS: begin
        read_only  = 1'b1;
        read_value = {status_tim_integral, 15'd0, status_tim_lock};
      end
      default:       hit = 1'b0;
    endcase
  end

  always @(posedge clk) begin
    if (!presetn) begin
      tim_loop_reg <= RESET_TIM_LOOP;
    end else if (write && (word == ADDR_TIM_LOOP)) begin
      tim_loop_reg <= pwdata & MASK_TIM_LOOP;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign tim_enable   = tim_loop_reg[0];
  assign tim_kp_shift = tim_loop_reg[12:8];
  assign tim_ki_shift = tim_loop_reg[20:16];

endmodule
