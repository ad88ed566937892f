// ============================================================================
// pkd_ctrl_counters.v : event counters, clear and snapshot
// ============================================================================
`include "pkd_defines.vh"

module pkd_ctrl_counters (
    input wire clk,
    input wire presetn,

    // Register access
    input  wire [`PKD_APB_ADDR_W-3:0] word,
    input  wire                       write,
    input  wire [`PKD_APB_DATA_W-1:0] pwdata,
    output reg                        hit,
    output reg                        read_only,
    output reg  [`PKD_APB_DATA_W-1:0] read_value,

    // Events
    input wire       sync_lof,
    input wire       sf_discard,
    input wire       commit_accepted,
    input wire       commit_refused,
    input wire [1:0] store_loss,
    input wire       sf_sent,
    input wire       seq_restart,
    input wire       sing_restart,
    input wire       seq_alias_fix,
    input wire [1:0] pilot_slip
);

  // ==========================================================================
  // Register offsets, in words
  // ==========================================================================
  localparam ADDR_W = `PKD_APB_ADDR_W - 2;
  localparam [ADDR_W-1:0] ADDR_LOF_COUNT = 10'h024;
  localparam [ADDR_W-1:0] ADDR_DISCARD_COUNT = 10'h025;
  localparam [ADDR_W-1:0] ADDR_ACCEPT_COUNT = 10'h026;
  localparam [ADDR_W-1:0] ADDR_REFUSE_COUNT = 10'h027;
  localparam [ADDR_W-1:0] ADDR_COUNTER_CLEAR = 10'h028;
  localparam [ADDR_W-1:0] ADDR_LOSS_COUNT = 10'h029;
  localparam [ADDR_W-1:0] ADDR_SENT_COUNT = 10'h02A;
  localparam [ADDR_W-1:0] ADDR_RESTART_COUNT = 10'h02B;
  localparam [ADDR_W-1:0] ADDR_SING_COUNT = 10'h02C;
  localparam [ADDR_W-1:0] ADDR_ALIAS_COUNT = 10'h02D;
  localparam [ADDR_W-1:0] ADDR_SLIP_COUNT = 10'h02E;
  localparam [ADDR_W-1:0] ADDR_SNAPSHOT = 10'h02F;

  // ==========================================================================
  // Field sizes
  // ==========================================================================
  localparam COUNT_W = 32;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam COUNTERS = 10;
  localparam CLEAR_W = COUNTERS;
  localparam SNAPSHOT_W = COUNTERS * COUNT_W;
  localparam LOSS_W = 2;
  localparam COUNT_LOF = 0;
  localparam COUNT_DISCARD = 1;
  localparam COUNT_ACCEPT = 2;
  localparam COUNT_REFUSE = 3;
  localparam COUNT_LOSS = 4;
  localparam COUNT_SENT = 5;
  localparam COUNT_RESTART = 6;
  localparam COUNT_SING = 7;
  localparam COUNT_ALIAS = 8;
  localparam COUNT_SLIP = 9;

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg [   COUNT_W-1:0] lof_count_reg;
  reg [   COUNT_W-1:0] lof_count_next;
  reg [   COUNT_W-1:0] discard_count_reg;
  reg [   COUNT_W-1:0] discard_count_next;
  reg [   COUNT_W-1:0] accept_count_reg;
  reg [   COUNT_W-1:0] accept_count_next;
  reg [   COUNT_W-1:0] refuse_count_reg;
  reg [   COUNT_W-1:0] refuse_count_next;
  reg [   COUNT_W-1:0] loss_count_reg;
  reg [   COUNT_W-1:0] loss_count_next;
  reg [   COUNT_W-1:0] sent_count_reg;
  reg [   COUNT_W-1:0] sent_count_next;
  reg [   COUNT_W-1:0] restart_count_reg;
  reg [   COUNT_W-1:0] restart_count_next;
  reg [   COUNT_W-1:0] sing_count_reg;
  reg [   COUNT_W-1:0] sing_count_next;
  reg [   COUNT_W-1:0] alias_count_reg;
  reg [   COUNT_W-1:0] alias_count_next;
  reg [   COUNT_W-1:0] slip_count_reg;
  reg [   COUNT_W-1:0] slip_count_next;
  reg [SNAPSHOT_W-1:0] snapshot_reg;
  reg [SNAPSHOT_W-1:0] snapshot_next;
  reg                  hold_reg;
  reg                  hold_next;

  wire [SNAPSHOT_W-1:0] live_counts = {
    slip_count_reg,
    alias_count_reg,
    sing_count_reg,
    restart_count_reg,
    sent_count_reg,
    loss_count_reg,
    refuse_count_reg,
    accept_count_reg,
    discard_count_reg,
    lof_count_reg
  };
  wire [SNAPSHOT_W-1:0] read_counts = hold_reg ? snapshot_reg : live_counts;

  // ==========================================================================
  // Read decode
  // ==========================================================================
  always @* begin
    hit        = 1'b1;
    read_only  = 1'b1;
    read_value = 32'd0;
    case (word)
      ADDR_LOF_COUNT:     read_value = read_counts[COUNT_LOF*COUNT_W+:COUNT_W];
      ADDR_DISCARD_COUNT: read_value = read_counts[COUNT_DISCARD*COUNT_W+:COUNT_W];
      ADDR_ACCEPT_COUNT:  read_value = read_counts[COUNT_ACCEPT*COUNT_W+:COUNT_W];
      ADDR_REFUSE_COUNT:  read_value = read_counts[COUNT_REFUSE*COUNT_W+:COUNT_W];
      ADDR_COUNTER_CLEAR: read_only = 1'b0;
      ADDR_LOSS_COUNT:    read_value = read_counts[COUNT_LOSS*COUNT_W+:COUNT_W];
      ADDR_SENT_COUNT:    read_value = read_counts[COUNT_SENT*COUNT_W+:COUNT_W];
      ADDR_RESTART_COUNT: read_value = read_counts[COUNT_RESTART*COUNT_W+:COUNT_W];
      ADDR_SING_COUNT:    read_value = read_counts[COUNT_SING*COUNT_W+:COUNT_W];
      ADDR_ALIAS_COUNT:   read_value = read_counts[COUNT_ALIAS*COUNT_W+:COUNT_W];
      ADDR_SLIP_COUNT:    read_value = read_counts[COUNT_SLIP*COUNT_W+:COUNT_W];
      ADDR_SNAPSHOT: begin
        read_only  = 1'b0;
        read_value = {31'd0, hold_reg};
      end
      default: begin
        hit       = 1'b0;
        read_only = 1'b0;
      end
    endcase
  end

  // ==========================================================================
  // Next state
  // ==========================================================================
  // Store losses and pilot slips can bring two events in one cycle
  function [COUNT_W-1:0] count_add;
    input [COUNT_W-1:0] count;
    input clear;
    input [LOSS_W-1:0] amount;
    reg [COUNT_W:0] sum;
    begin
      sum = {1'b0, count} + {{(COUNT_W + 1 - LOSS_W) {1'b0}}, amount};
      if (clear) begin
        count_add = {{(COUNT_W - LOSS_W) {1'b0}}, amount};
      end else if (sum[COUNT_W]) begin
        count_add = COUNT_MAX;
      end else begin
        count_add = sum[COUNT_W-1:0];
      end
    end
  endfunction

  wire snapshot_write = write && (word == ADDR_SNAPSHOT);
  wire snapshot_take = snapshot_write && pwdata[0];
  wire snapshot_clear = snapshot_write && pwdata[1];
  wire [LOSS_W-1:0] slip_amount = {1'b0, pilot_slip[0]} + {1'b0, pilot_slip[1]};

  wire [CLEAR_W-1:0] clear_bits = (write && (word == ADDR_COUNTER_CLEAR)) ?
      pwdata[CLEAR_W-1:0] : {CLEAR_W{snapshot_clear}};
  wire unused_pwdata = ^pwdata[`PKD_APB_DATA_W-1:CLEAR_W];

  always @* begin
    hold_next          = snapshot_write ? pwdata[0] : hold_reg;

    lof_count_next     = count_add(lof_count_reg, clear_bits[0], {1'b0, sync_lof});
    discard_count_next = count_add(discard_count_reg, clear_bits[1], {1'b0, sf_discard});
    accept_count_next  = count_add(accept_count_reg, clear_bits[2], {1'b0, commit_accepted});
    refuse_count_next  = count_add(refuse_count_reg, clear_bits[3], {1'b0, commit_refused});
    loss_count_next    = count_add(loss_count_reg, clear_bits[4], store_loss);
    sent_count_next    = count_add(sent_count_reg, clear_bits[5], {1'b0, sf_sent});
    restart_count_next = count_add(restart_count_reg, clear_bits[6], {1'b0, seq_restart});
    sing_count_next    = count_add(sing_count_reg, clear_bits[7], {1'b0, sing_restart});
    alias_count_next   = count_add(alias_count_reg, clear_bits[8], {1'b0, seq_alias_fix});
    slip_count_next    = count_add(slip_count_reg, clear_bits[9], slip_amount);
    snapshot_next      = snapshot_take ? live_counts : snapshot_reg;
  end

  // ==========================================================================
  // State
  // ==========================================================================
  always @(posedge clk) begin
    if (!presetn) begin
      lof_count_reg      <= {COUNT_W{1'b0}};
      discard_count_reg  <= {COUNT_W{1'b0}};
      accept_count_reg   <= {COUNT_W{1'b0}};
      refuse_count_reg   <= {COUNT_W{1'b0}};
      loss_count_reg     <= {COUNT_W{1'b0}};
      sent_count_reg     <= {COUNT_W{1'b0}};
      restart_count_reg  <= {COUNT_W{1'b0}};
      sing_count_reg     <= {COUNT_W{1'b0}};
      alias_count_reg    <= {COUNT_W{1'b0}};
      slip_count_reg     <= {COUNT_W{1'b0}};
      snapshot_reg       <= {SNAPSHOT_W{1'b0}};
      hold_reg           <= 1'b0;
    end else begin
      lof_count_reg      <= lof_count_next;
      discard_count_reg  <= discard_count_next;
      accept_count_reg   <= accept_count_next;
      refuse_count_reg   <= refuse_count_next;
      loss_count_reg     <= loss_count_next;
      sent_count_reg     <= sent_count_next;
      restart_count_reg  <= restart_count_next;
      sing_count_reg     <= sing_count_next;
      alias_count_reg    <= alias_count_next;
      slip_count_reg     <= slip_count_next;
      snapshot_reg       <= snapshot_next;
      hold_reg           <= hold_next;
    end
  end

endmodule
