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
    output reg                        hit,
    output reg                        read_only,
    output reg  [`PKD_APB_DATA_W-1:0] read_value,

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
  // Register offsets and reset values
  // ==========================================================================
  localparam ADDR_W = `PKD_APB_ADDR_W - 2;
  localparam [ADDR_W-1:0] ADDR_SEQ_CTRL = 10'h030;
  localparam [ADDR_W-1:0] ADDR_SEQ_STATUS = 10'h031;
  localparam [ADDR_W-1:0] ADDR_SEQ_SETTLE = 10'h032;
  localparam [ADDR_W-1:0] ADDR_SEQ_CMA = 10'h033;
  localparam [ADDR_W-1:0] ADDR_SEQ_RDE = 10'h034;
  localparam [ADDR_W-1:0] ADDR_SEQ_FINE = 10'h035;
  localparam [ADDR_W-1:0] ADDR_SEQ_FRAME = 10'h036;
  localparam [ADDR_W-1:0] ADDR_SEQ_ALIAS = 10'h037;

  localparam TIMEOUT_W = 16;
  localparam [TIMEOUT_W-1:0] RESET_TIMEOUT_SETTLE = 16'd40;
  localparam [TIMEOUT_W-1:0] RESET_TIMEOUT_CMA = 16'd192;
  localparam [TIMEOUT_W-1:0] RESET_TIMEOUT_RDE = 16'd160;
  localparam [TIMEOUT_W-1:0] RESET_TIMEOUT_FINE = 16'd96;
  localparam [3:0] RESET_ALIAS_LIMIT = 4'd4;

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg                 seq_enable_reg;
  reg                 restart_write_reg;
  reg [TIMEOUT_W-1:0] timeout_settle_reg;
  reg [TIMEOUT_W-1:0] timeout_cma_reg;
  reg [TIMEOUT_W-1:0] timeout_rde_reg;
  reg [TIMEOUT_W-1:0] timeout_fine_reg;
  reg [          3:0] alias_limit_reg;

  wire ctrl_write = write && (word == ADDR_SEQ_CTRL);
  wire unused_pwdata = ^pwdata[`PKD_APB_DATA_W-1:TIMEOUT_W];

  always @(posedge clk) begin
    if (!presetn) begin
      seq_enable_reg     <= 1'b0;
      restart_write_reg  <= 1'b0;
      timeout_settle_reg <= RESET_TIMEOUT_SETTLE;
      timeout_cma_reg    <= RESET_TIMEOUT_CMA;
      timeout_rde_reg    <= RESET_TIMEOUT_RDE;
      timeout_fine_reg   <= RESET_TIMEOUT_FINE;
      alias_limit_reg    <= RESET_ALIAS_LIMIT;
    end else begin
      restart_write_reg <= ctrl_write && pwdata[0] && pwdata[1];
      if (write) begin
        case (word)
          ADDR_SEQ_CTRL:   seq_enable_reg <= pwdata[0];
          ADDR_SEQ_SETTLE: timeout_settle_reg <= pwdata[TIMEOUT_W-1:0];
          ADDR_SEQ_CMA:    timeout_cma_reg <= pwdata[TIMEOUT_W-1:0];
          ADDR_SEQ_RDE:    timeout_rde_reg <= pwdata[TIMEOUT_W-1:0];
          ADDR_SEQ_FINE:   timeout_fine_reg <= pwdata[TIMEOUT_W-1:0];
          ADDR_SEQ_ALIAS:  alias_limit_reg <= pwdata[3:0];
          default:         ;
        endcase
      end
    end
  end

  // ==========================================================================
  // Read decode
  // ==========================================================================
  always @* begin
    hit        = 1'b1;
    read_only  = 1'b0;
    read_value = 32'd0;
    case (word)
      ADDR_SEQ_CTRL: read_value = {31'd0, seq_enable_reg};
      ADDR_SEQ_STATUS: begin
        read_only = 1'b1;
        read_value = {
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
      end
      ADDR_SEQ_SETTLE: read_value = {16'd0, timeout_settle_reg};
      ADDR_SEQ_CMA:    read_value = {16'd0, timeout_cma_reg};
      ADDR_SEQ_RDE:    read_value = {16'd0, timeout_rde_reg};
      ADDR_SEQ_FINE:   read_value = {16'd0, timeout_fine_reg};
      ADDR_SEQ_FRAME: begin
        read_only  = 1'b1;
        read_value = {22'd0, seq_frame_timeout};
      end
      ADDR_SEQ_ALIAS:  read_value = {28'd0, alias_limit_reg};
      default:         hit = 1'b0;
    endcase
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign seq_enable        = seq_enable_reg;
  assign seq_restart_write = restart_write_reg;
  assign timeout_settle    = timeout_settle_reg;
  assign timeout_cma       = timeout_cma_reg;
  assign timeout_rde       = timeout_rde_reg;
  assign timeout_fine      = timeout_fine_reg;
  assign seq_alias_limit   = alias_limit_reg;

endmodule
