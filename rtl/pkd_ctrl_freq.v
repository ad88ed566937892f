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
    output reg                        hit,
    output reg                        read_only,
    output reg  [`PKD_APB_DATA_W-1:0] read_value,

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
  // Register offsets, reset values and masks
  // ==========================================================================
  localparam ADDR_W = `PKD_APB_ADDR_W - 2;
  localparam [ADDR_W-1:0] ADDR_FREQ_CTRL = 10'h03C;
  localparam [ADDR_W-1:0] ADDR_FREQ_LOOP = 10'h03D;
  localparam [ADDR_W-1:0] ADDR_FREQ_STATUS = 10'h03E;
  localparam [ADDR_W-1:0] ADDR_ALIAS_STATUS = 10'h03F;

  localparam [31:0] RESET_FREQ_CTRL = 32'h0000_2800;
  localparam [31:0] RESET_FREQ_LOOP = 32'h0000_0600;
  localparam [31:0] MASK_FREQ_CTRL = 32'h0000_FF27;
  localparam [31:0] MASK_FREQ_LOOP = 32'h0000_0F0F;
  localparam FREQ_STEP_ALIAS = 4;

  // ==========================================================================
  // Control registers
  // ==========================================================================
  reg  [31:0] freq_ctrl_reg;
  reg  [31:0] freq_loop_reg;
  reg         alias_step_reg;

  wire        ctrl_write = write && (word == ADDR_FREQ_CTRL);
  wire        loop_write = write && (word == ADDR_FREQ_LOOP);

  always @(posedge clk) begin
    if (!presetn) begin
      freq_ctrl_reg  <= RESET_FREQ_CTRL;
      freq_loop_reg  <= RESET_FREQ_LOOP;
      alias_step_reg <= 1'b0;
    end else begin
      if (ctrl_write) begin
        freq_ctrl_reg <= pwdata & MASK_FREQ_CTRL;
      end
      if (loop_write) begin
        freq_loop_reg <= pwdata & MASK_FREQ_LOOP;
      end
      alias_step_reg <= ctrl_write && pwdata[FREQ_STEP_ALIAS];
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  // Counts and the last verdict follow the datapath reset.
  reg  [ 3:0] acq_count_reg;
  reg  [ 7:0] alias_verdicts_reg;
  reg         alias_false_reg;
  reg         alias_down_reg;
  reg  [15:0] alias_metric_reg;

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
  // Read decode
  // ==========================================================================
  always @* begin
    hit        = 1'b1;
    read_only  = 1'b0;
    read_value = 32'd0;
    case (word)
      ADDR_FREQ_CTRL: read_value = freq_ctrl_reg;
      ADDR_FREQ_LOOP: read_value = freq_loop_reg;
      ADDR_FREQ_STATUS: begin
        read_only  = 1'b1;
        read_value = status_freq;
      end
      ADDR_ALIAS_STATUS: begin
        read_only  = 1'b1;
        read_value = status_alias;
      end
      default:        hit = 1'b0;
    endcase
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign freq_acquire    = freq_ctrl_reg[0];
  assign freq_loop       = freq_ctrl_reg[1];
  assign freq_alias      = freq_ctrl_reg[2];
  assign alias_step      = alias_step_reg;
  assign alias_step_down = freq_ctrl_reg[5];
  assign alias_length    = freq_ctrl_reg[11:8];
  assign alias_threshold = freq_ctrl_reg[15:12];
  assign freq_kp         = freq_loop_reg[3:0];
  assign freq_ki         = freq_loop_reg[11:8];

endmodule
