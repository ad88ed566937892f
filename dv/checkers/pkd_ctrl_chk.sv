// ============================================================================
// pkd_ctrl_chk.sv : APB, commit and bank assertions for pkd_ctrl
// ============================================================================
`include "pkd_defines.vh"

module pkd_ctrl_chk (
    input wire                       clk,
    input wire                       aresetn,
    input wire                       presetn,
    input wire                       psel,
    input wire                       penable,
    input wire                       pwrite,
    input wire [`PKD_APB_ADDR_W-1:0] paddr,
    input wire [`PKD_APB_DATA_W-1:0] pwdata,
    input wire [`PKD_APB_DATA_W-1:0] prdata,
    input wire                       pready,
    input wire                       pslverr,
    input wire [     `PKD_CFG_W-1:0] cfg_bank0,
    input wire [     `PKD_CFG_W-1:0] cfg_bank1,
    input wire                       active_epoch,
    input wire                       commit_pending,
    input wire                       commit_start,
    input wire                       commit_bank,
    input wire                       epoch_flip
);

  // Longest wait, the tap window busy time and the normal wait state
  localparam MAX_WAIT = 14;

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // APB handshake
  // ==========================================================================
  // No transfer completes while the register file is in reset
  no_ready_in_reset :
  assert property (!presetn |-> !pready && !pslverr && (prdata == '0));

  ready_only_in_access :
  assert property (disable iff (!presetn) pready |-> psel && penable);

  error_only_with_ready :
  assert property (disable iff (!presetn) pslverr |-> pready);

  ready_is_one_cycle :
  assert property (disable iff (!presetn) pready |=> !pready);

  read_data_only_with_ready :
  assert property (disable iff (!presetn) !pready |-> (prdata == '0));

  write_returns_no_data :
  assert property (disable iff (!presetn) pready && pwrite |-> (prdata == '0));

  access_completes :
  assert property (disable iff (!presetn) psel && penable && !pready |-> ##[1:MAX_WAIT] pready);

  // Requester side of the protocol, checked so that a faulty bench is caught
  setup_then_access :
  assert property (disable iff (!presetn) psel && !penable |=> psel && penable);

  access_held_until_ready :
  assert property (disable iff (!presetn) psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));

  // ==========================================================================
  // Commit and banks
  // ==========================================================================
  // A bank changes only while the other bank is in use and no flip is awaited
  bank0_quiet_in_use :
  assert property (disable iff (!aresetn) $past(
      aresetn
  ) && (cfg_bank0 != $past(
      cfg_bank0
  )) |-> $past(
      active_epoch
  ) && !$past(
      commit_pending
  ));

  bank1_quiet_in_use :
  assert property (disable iff (!aresetn) $past(
      aresetn
  ) && (cfg_bank1 != $past(
      cfg_bank1
  )) |-> !$past(
      active_epoch
  ) && !$past(
      commit_pending
  ));

  epoch_flips_only_when_pending :
  assert property (disable iff (!aresetn) $past(
      aresetn
  ) && (active_epoch != $past(
      active_epoch
  )) |-> $past(
      commit_pending
  ) && $past(
      epoch_flip
  ));

  flip_requested_only_when_pending :
  assert property (disable iff (!aresetn) epoch_flip |-> commit_pending);

  start_is_one_cycle :
  assert property (disable iff (!aresetn) commit_start |=> !commit_start);

  start_targets_free_bank :
  assert property (disable iff (!aresetn)
      commit_start |-> commit_pending && (commit_bank != active_epoch));

endmodule

bind pkd_ctrl pkd_ctrl_chk u_pkd_ctrl_chk (
    .clk           (clk),
    .aresetn       (aresetn),
    .presetn       (presetn),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .cfg_bank0     (cfg_bank0),
    .cfg_bank1     (cfg_bank1),
    .active_epoch  (active_epoch),
    .commit_pending(commit_pending),
    .commit_start  (commit_start),
    .commit_bank   (commit_bank),
    .epoch_flip    (epoch_flip)
);
