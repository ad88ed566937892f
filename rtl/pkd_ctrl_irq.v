// ============================================================================
// pkd_ctrl_irq.v : interrupt status, enable and line
// ============================================================================
`include "pkd_defines.vh"

module pkd_ctrl_irq (
    input wire clk,
    input wire presetn,

    // Register access
    input  wire [`PKD_APB_ADDR_W-3:0] word,
    input  wire                       write,
    input  wire [`PKD_APB_DATA_W-1:0] pwdata,
    output reg                        hit,
    output reg  [`PKD_APB_DATA_W-1:0] read_value,

    // Events
    input wire       commit_refused,
    input wire       epoch_flip,
    input wire       sync_lof,
    input wire       sf_discard,
    input wire       sing_restart,
    input wire       seq_locked,
    input wire       seq_timeout,
    input wire [1:0] store_loss,
    input wire       seq_lock_loss,
    input wire       commit_accepted,
    input wire       seq_alias_fix,

    output wire irq
);

  // ==========================================================================
  // Register offsets and bits
  // ==========================================================================
  localparam ADDR_W = `PKD_APB_ADDR_W - 2;
  localparam [ADDR_W-1:0] ADDR_IRQ_ENABLE = 10'h020;
  localparam [ADDR_W-1:0] ADDR_IRQ_STATUS = 10'h021;

  localparam IRQ_W = 11;
  localparam IRQ_COMMIT_REFUSED = 0;
  localparam IRQ_EPOCH_FLIP = 1;
  localparam IRQ_LOSS_OF_FRAME = 2;
  localparam IRQ_SF_DISCARD = 3;
  localparam IRQ_SINGULARITY = 4;
  localparam IRQ_SEQ_LOCKED = 5;
  localparam IRQ_SEQ_TIMEOUT = 6;
  localparam IRQ_STORE_LOSS = 7;
  localparam IRQ_LOCK_LOSS = 8;
  localparam IRQ_COMMIT_ACCEPT = 9;
  localparam IRQ_ALIAS_FIX = 10;

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg [IRQ_W-1:0] irq_enable_reg;
  reg [IRQ_W-1:0] irq_enable_next;
  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_status_next;
  reg             irq_reg;
  reg             irq_next;

  // ==========================================================================
  // Read decode
  // ==========================================================================
  always @* begin
    hit        = 1'b1;
    read_value = 32'd0;
    case (word)
      ADDR_IRQ_ENABLE: read_value = {21'd0, irq_enable_reg};
      ADDR_IRQ_STATUS: read_value = {21'd0, irq_status_reg};
      default:         hit = 1'b0;
    endcase
  end

  // ==========================================================================
  // Next state
  // ==========================================================================
  reg [IRQ_W-1:0] irq_events;

  always @* begin
    irq_events                     = {IRQ_W{1'b0}};
    irq_events[IRQ_COMMIT_REFUSED] = commit_refused;
    irq_events[IRQ_EPOCH_FLIP]     = epoch_flip;
    irq_events[IRQ_LOSS_OF_FRAME]  = sync_lof;
    irq_events[IRQ_SF_DISCARD]     = sf_discard;
    irq_events[IRQ_SINGULARITY]    = sing_restart;
    irq_events[IRQ_SEQ_LOCKED]     = seq_locked;
    irq_events[IRQ_SEQ_TIMEOUT]    = seq_timeout;
    irq_events[IRQ_STORE_LOSS]     = (store_loss != 2'b00);
    irq_events[IRQ_LOCK_LOSS]      = seq_lock_loss;
    irq_events[IRQ_COMMIT_ACCEPT]  = commit_accepted;
    irq_events[IRQ_ALIAS_FIX]      = seq_alias_fix;
  end

  wire [IRQ_W-1:0] w1c_bits = (write && (word == ADDR_IRQ_STATUS)) ?
      pwdata[IRQ_W-1:0] : {IRQ_W{1'b0}};
  wire unused_pwdata = ^pwdata[`PKD_APB_DATA_W-1:IRQ_W];

  always @* begin
    irq_enable_next = (write && (word == ADDR_IRQ_ENABLE)) ? pwdata[IRQ_W-1:0] : irq_enable_reg;

    // An event wins over a clear in the same cycle
    irq_status_next = (irq_status_reg & ~w1c_bits) | irq_events;
    irq_next        = |(irq_status_reg & irq_enable_reg);
  end

  // ==========================================================================
  // State
  // ==========================================================================
  always @(posedge clk) begin
    if (!presetn) begin
      irq_enable_reg <= {IRQ_W{1'b0}};
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      irq_enable_reg <= irq_enable_next;
      irq_status_reg <= irq_status_next;
      irq_reg        <= irq_next;
    end
  end

  assign irq = irq_reg;

endmodule
