// ============================================================================
// pkd_ctrl_chk.sv : APB, commit, counter and sequencer assertions
// ============================================================================
`include "pkd_defines.vh"

module pkd_ctrl_chk #(
    parameter LANES = 16
) (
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
    input wire                       epoch_flip,
    input wire                       commit_accepted,
    input wire [                7:0] commit_error,
    input wire                       divide_start,
    input wire                       divide_busy,

    // Requests from the register file to logic reset by aresetn
    input wire [5:0] datapath_pulses,

    // Interrupts and counters
    input wire [ 10:0] irq_events,
    input wire [ 10:0] irq_status,
    input wire [319:0] counts,
    input wire [ 19:0] amounts,
    input wire [  9:0] clears,
    input wire [319:0] snapshot,
    input wire         snapshot_take,

    // Sequencer
    input wire       seq_enable,
    input wire       seq_restart_write,
    input wire [1:0] sync_state,
    input wire [2:0] seq_state,
    input wire       seq_restart,
    input wire       seq_eq_restart,
    input wire       seq_out_enable,
    input wire       alias_step,
    input wire       alias_step_down,
    input wire       alias_down,
    input wire       seq_locked,
    input wire       seq_timeout,
    input wire       seq_lock_loss,
    input wire       seq_alias_fix,
    input wire       seq_expired,
    input wire       seq_fixes_spent,
    input wire       seq_false_verdict,
    input wire       tim_lock,
    input wire       agc_settled,
    input wire       eq_converged,
    input wire       sync_enable_field,
    input wire       sync_enable
);

  // Longest wait, the tap window busy time and the normal wait state
  localparam MAX_WAIT = 14;

  localparam COUNT_W = 32;
  localparam COUNTERS = 10;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  localparam [2:0] SETTLE = 3'd0;
  localparam [2:0] CMA = 3'd1;
  localparam [2:0] RDE = 3'd2;
  localparam [2:0] FRAME = 3'd3;
  localparam [2:0] FINE = 3'd4;
  localparam [2:0] LOCKED = 3'd5;
  localparam [2:0] MANUAL = 3'd7;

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
  // Requests to logic in datapath reset
  // ==========================================================================
  localparam [`PKD_APB_ADDR_W-1:0] OFFSET_TAP_DATA = 'h074;
  localparam [`PKD_APB_ADDR_W-1:0] OFFSET_TAP_CTRL = 'h078;
  localparam [`PKD_APB_ADDR_W-1:0] OFFSET_SEQ_CTRL = 'h0C0;
  localparam [`PKD_APB_ADDR_W-1:0] OFFSET_FREQ_CTRL = 'h0F0;

  wire datapath_request = (paddr == OFFSET_TAP_DATA) || (pwrite && (paddr == OFFSET_TAP_CTRL)) ||
      (pwrite && (paddr == OFFSET_FREQ_CTRL) && pwdata[4]) ||
      (pwrite && (paddr == OFFSET_SEQ_CTRL) && (pwdata[1:0] == 2'b11));

  // No wait state is added while aresetn is low, so the refusal follows at once
  refused_in_datapath_reset :
  assert property (disable iff (!presetn)
      psel && penable && !pready && !aresetn && datapath_request |=> pready && pslverr);

  // A request pulse follows a transfer performed with aresetn high
  no_request_from_reset_cycle :
  assert property (disable iff (!presetn) !$past(aresetn) |-> (datapath_pulses == '0));

  // ==========================================================================
  // Commit and banks
  // ==========================================================================
  // Every check finds the divider idle, so its start is never lost
  check_finds_divider_idle :
  assert property (disable iff (!presetn || !aresetn) divide_start |-> !divide_busy);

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

  // ==========================================================================
  // Commit rule
  // ==========================================================================
  // The active bank changes only at an epoch flip, the free bank only by an
  // accepted check, and a flip follows an accepted check. Both banks always
  // hold a set that passes the range and capacity rules.
  localparam MIN_SYMBOLS = (LANES == 16) ? 14 : 3;
  localparam STORE_LIMIT = (`PKD_STORE_BEATS - 44) * MIN_SYMBOLS - 31;

  function automatic set_passes(input [`PKD_CFG_W-1:0] set);
    reg [ 8:0] p;
    reg [11:0] m;
    reg [ 2:0] k;
    reg [ 3:0] taps;
    reg [20:0] length;
    reg [11:0] load;
    begin
      p          = set[`PKD_CFG_P];
      m          = set[`PKD_CFG_M];
      k          = set[`PKD_CFG_K];
      taps       = set[`PKD_CFG_EQ_TAPS];
      length     = m * p;
      load       = k * p;
      set_passes = (p >= `PKD_P_MIN) && (p <= `PKD_P_MAX) && (k >= 3'd1) && (k <= 3'd4) &&
          (set[`PKD_CFG_EM_CAND] != 2'd3) && (set[`PKD_CFG_MA_LEN] != 5'd0) &&
          (taps >= 4'd3) && taps[0] && (length >= 21'd1024) && (length <= `PKD_L_MAX) &&
          (length >= 21'd64 + p) && (load <= STORE_LIMIT);
    end
  endfunction

  wire [`PKD_CFG_W-1:0] active_bank = active_epoch ? cfg_bank1 : cfg_bank0;
  wire [`PKD_CFG_W-1:0] free_bank = active_epoch ? cfg_bank0 : cfg_bank1;
  reg                   checked_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      checked_reg <= 1'b0;
    end else if (commit_start) begin
      checked_reg <= 1'b1;
    end else if (epoch_flip) begin
      checked_reg <= 1'b0;
    end
  end

  active_bank_changes_only_at_flip :
  assert property (disable iff (!aresetn)
      $past(aresetn) && (active_epoch == $past(active_epoch)) |-> active_bank == $past(active_bank));

  epoch_flip_after_checked_commit :
  assert property (disable iff (!aresetn) epoch_flip |-> checked_reg || commit_start);

  free_bank_from_accepted_check :
  assert property (disable iff (!aresetn)
      $past(aresetn) && (active_epoch == $past(active_epoch)) && (free_bank != $past(free_bank))
      |-> commit_start && commit_accepted && (commit_error == 8'd0));

  banks_pass_check :
  assert property (disable iff (!aresetn) set_passes(cfg_bank0) && set_passes(cfg_bank1));

  // ==========================================================================
  // Interrupts and counters
  // ==========================================================================
  // Expected values are registered from the inputs of each cycle, so that
  // every check compares two values of the same edge.
  reg                            checked;
  reg     [                10:0] expected_irq;
  reg     [COUNTERS*COUNT_W-1:0] expected_counts;
  reg     [COUNTERS*COUNT_W-1:0] expected_snapshot;
  reg     [           COUNT_W:0] sum;
  integer                        counter;

  always @(posedge clk) begin
    checked      <= presetn && aresetn;
    expected_irq <= irq_events;
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
      sum = {1'b0, counts[counter*COUNT_W+:COUNT_W]} + {{(COUNT_W - 1) {1'b0}}, amounts[counter*2+:2]};
      if (clears[counter]) begin
        expected_counts[counter*COUNT_W+:COUNT_W] <= {
          {(COUNT_W - 2) {1'b0}}, amounts[counter*2+:2]
        };
      end else if (sum[COUNT_W]) begin
        expected_counts[counter*COUNT_W+:COUNT_W] <= COUNT_MAX;
      end else begin
        expected_counts[counter*COUNT_W+:COUNT_W] <= sum[COUNT_W-1:0];
      end
    end
    expected_snapshot <= snapshot_take ? counts : snapshot;
  end

  // An event sets its bit whatever the clear of the same cycle
  irq_event_never_lost :
  assert property (disable iff (!presetn) checked |-> ((irq_status & expected_irq) == expected_irq));

  // Each counter adds its events, saturates, and a clear keeps the event of its
  // cycle. Benches that load a counter from the testbench leave this out.
`ifdef PKD_STORE_LOSS_INJECT
`define PKD_COUNTER_LOAD
`endif
`ifndef PKD_COUNTER_LOAD
  counters_follow_events :
  assert property (disable iff (!presetn) checked |-> (counts == expected_counts));
`endif

  snapshot_takes_counts :
  assert property (disable iff (!presetn) checked |-> (snapshot == expected_snapshot));

  // ==========================================================================
  // Acquisition sequencer
  // ==========================================================================
  reg       previous_enable;
  reg [2:0] previous_state;
  reg       restart_cause;
  reg       spent_verdict;

  always @(posedge clk) begin
    previous_enable <= seq_enable;
    previous_state  <= seq_state;
    restart_cause   <= seq_restart_write || seq_expired || (seq_false_verdict && seq_fixes_spent);
    spent_verdict   <= seq_false_verdict && seq_fixes_spent;
  end

  state_is_legal :
  assert property (disable iff (!presetn) (seq_state <= LOCKED) || (seq_state == MANUAL));

  manual_follows_enable :
  assert property (disable iff (!presetn || !aresetn)
      checked |-> ((seq_state == MANUAL) == !previous_enable));

  output_only_in_locked :
  assert property (disable iff (!presetn)
      (seq_state != MANUAL) && seq_out_enable |-> (seq_state == LOCKED));

  manual_passes_frame_lock :
  assert property (disable iff (!presetn)
      (seq_state == MANUAL) |-> (seq_out_enable == (sync_state == 2'd2)));

  // Pulses
  restart_is_one_cycle :
  assert property (disable iff (!presetn || !aresetn) seq_restart |=> !seq_restart);

  locked_is_one_cycle :
  assert property (disable iff (!presetn || !aresetn) seq_locked |=> !seq_locked);

  lock_loss_is_one_cycle :
  assert property (disable iff (!presetn || !aresetn) seq_lock_loss |=> !seq_lock_loss);

  alias_steps_are_apart :
  assert property (disable iff (!presetn || !aresetn) alias_step |=> !alias_step);

  locked_and_loss_exclusive :
  assert property (disable iff (!presetn || !aresetn) !(seq_locked && seq_lock_loss));

  fix_and_restart_exclusive :
  assert property (disable iff (!presetn || !aresetn) !(seq_alias_fix && seq_restart));

  // Causes
  restart_has_cause :
  assert property (disable iff (!presetn || !aresetn) checked && seq_restart |-> restart_cause);

  timeout_restarts :
  assert property (disable iff (!presetn || !aresetn)
      seq_timeout |-> (seq_restart && (seq_state == SETTLE)) || (seq_eq_restart && (seq_state == CMA)));

  cma_restart_after_timeout :
  assert property (disable iff (!presetn || !aresetn)
      checked && seq_eq_restart |-> seq_timeout && (seq_state == CMA) &&
      ((previous_state == CMA) || (previous_state == RDE)));

  cma_leaves_for_rde :
  assert property (disable iff (!presetn || !aresetn)
      checked && (previous_state == CMA) && (seq_state != CMA) |->
      (seq_state == RDE) || (seq_state == SETTLE) || (seq_state == MANUAL));

  frame_entered_from_rde :
  assert property (disable iff (!presetn || !aresetn)
      checked && (seq_state == FRAME) && (previous_state != FRAME) |-> (previous_state == RDE));

  restart_goes_to_settle :
  assert property (disable iff (!presetn || !aresetn) seq_restart |-> (seq_state == SETTLE));

  locked_entered_from_fine :
  assert property (disable iff (!presetn || !aresetn)
      checked && (seq_state == LOCKED) && (previous_state != LOCKED) |->
      (previous_state == FINE) && seq_locked);

  lock_loss_leaves_locked :
  assert property (disable iff (!presetn || !aresetn)
      checked && seq_lock_loss |-> (previous_state == LOCKED) && (seq_state != LOCKED));

  frame_loss_keeps_taps :
  assert property (disable iff (!presetn || !aresetn)
      checked && (seq_state == RDE) && (previous_state >= FRAME) && (previous_state <= LOCKED)
      |-> !seq_restart);

  alias_step_only_in_fine :
  assert property (disable iff (!presetn || !aresetn) alias_step |-> (seq_state == FINE));

  // Alias fix direction
  one_step_per_fix :
  assert property (disable iff (!presetn || !aresetn) alias_step == seq_alias_fix);

  step_follows_check :
  assert property (disable iff (!presetn || !aresetn)
      $past(presetn && aresetn) && alias_step |-> (alias_step_down == $past(alias_down)));

  step_direction_holds :
  assert property (disable iff (!presetn || !aresetn)
      $past(presetn && aresetn) && !alias_step |-> $stable(alias_step_down));

  // ==========================================================================
  // Acquisition after a restart
  // ==========================================================================
  logic [7:0] run_cycles;

  pkd_chk_run_cycles u_run_cycles (
      .clk    (clk),
      .aresetn(aresetn),
      .count  (run_cycles)
  );

  wire restart_pulse = seq_restart || seq_eq_restart;

  // SETTLE ends on a settled front end outside the cycle of a seq_restart
  settle_ends_on_settled_front :
  assert property (disable iff (!presetn || !aresetn)
      run_cycles >= 8'd1 && ($past(seq_state) == SETTLE) && (seq_state == CMA) |->
      $past(tim_lock && agc_settled && !seq_restart));

  // The convergence measure alone ends CMA, and neither in the cycle of a
  // restart pulse nor in the one after it
  cma_ends_on_convergence :
  assert property (disable iff (!presetn || !aresetn)
      run_cycles >= 8'd2 && ($past(seq_state) == CMA) && (seq_state == RDE) |->
      $past(eq_converged) && !$past(restart_pulse) && !$past(restart_pulse, 2));

  // Frame sync held in hunt in SETTLE and CMA, and in every other state,
  // MANUAL included, driven by SYNC_CTRL.ENABLE
  sync_held_in_settle_and_cma :
  assert property (disable iff (!presetn)
      sync_enable == (sync_enable_field && (seq_state != SETTLE) && (seq_state != CMA)));

  // ==========================================================================
  // Coverage of the sequencer and the interrupt sources
  // ==========================================================================
  wire moved = checked && (seq_state != previous_state);

  c_seq_manual_to_settle :
  cover property (disable iff (!presetn || !aresetn) moved && previous_state == MANUAL && seq_state == SETTLE);

  c_seq_settle_to_cma :
  cover property (disable iff (!presetn || !aresetn) moved && previous_state == SETTLE && seq_state == CMA);

  c_seq_cma_to_rde :
  cover property (disable iff (!presetn || !aresetn) moved && previous_state == CMA && seq_state == RDE);

  c_seq_rde_to_frame :
  cover property (disable iff (!presetn || !aresetn) moved && previous_state == RDE && seq_state == FRAME);

  c_seq_frame_to_fine :
  cover property (disable iff (!presetn || !aresetn) moved && previous_state == FRAME && seq_state == FINE);

  c_seq_fine_to_locked :
  cover property (disable iff (!presetn || !aresetn) moved && previous_state == FINE && seq_state == LOCKED);

  c_seq_fine_alias_fix :
  cover property (disable iff (!presetn || !aresetn) checked && seq_alias_fix && seq_state == FINE &&
      previous_state == FINE);

  c_seq_locked_to_fine :
  cover property (disable iff (!presetn || !aresetn) moved && previous_state == LOCKED && seq_state == FINE);

  c_seq_frame_to_rde :
  cover property (disable iff (!presetn || !aresetn) moved && previous_state == FRAME && seq_state == RDE);

  c_seq_fine_to_rde :
  cover property (disable iff (!presetn || !aresetn) moved && previous_state == FINE && seq_state == RDE);

  c_seq_locked_to_rde :
  cover property (disable iff (!presetn || !aresetn) moved && previous_state == LOCKED && seq_state == RDE);

  c_seq_any_to_manual :
  cover property (disable iff (!presetn || !aresetn) moved && previous_state != MANUAL && seq_state == MANUAL);

  c_seq_restart_written :
  cover property (disable iff (!presetn || !aresetn) checked && seq_restart_write && seq_state == SETTLE);

  // A restart from LOCKED that passes SETTLE and stays in CMA past its first cycle
  reg restart_from_locked;

  always @(posedge clk) begin
    if (!presetn || !aresetn) begin
      restart_from_locked <= 1'b0;
    end else if (seq_restart) begin
      restart_from_locked <= checked && (previous_state == LOCKED);
    end else if ((seq_state != SETTLE) && (seq_state != CMA)) begin
      restart_from_locked <= 1'b0;
    end
  end

  c_seq_restart_from_locked_in_cma :
  cover property (disable iff (!presetn || !aresetn)
      checked && restart_from_locked && seq_state == CMA && previous_state == CMA);

  // Timeouts, by the state they end
  c_seq_timeout_settle :
  cover property (disable iff (!presetn || !aresetn) checked && seq_timeout && previous_state == SETTLE);

  c_seq_timeout_cma :
  cover property (disable iff (!presetn || !aresetn) checked && seq_timeout && previous_state == CMA);

  c_seq_timeout_rde :
  cover property (disable iff (!presetn || !aresetn) checked && seq_timeout && previous_state == RDE);

  c_seq_timeout_frame :
  cover property (disable iff (!presetn || !aresetn) checked && seq_timeout && previous_state == FRAME);

  c_seq_timeout_fine :
  cover property (disable iff (!presetn || !aresetn) checked && seq_timeout && previous_state == FINE &&
      !spent_verdict);

  // seq_restart follows the verdict by one cycle, in SETTLE, where no
  // verdict counts, so the verdict is taken from the cycle before
  c_seq_fixes_spent :
  cover property (disable iff (!presetn || !aresetn) checked && seq_restart && spent_verdict);

  // Interrupt sources, one named point each, because the coverage counters
  // merge the instances of a generate loop
  c_irq_commit_refused :
  cover property (disable iff (!presetn) irq_events[0]);

  c_irq_epoch_flip :
  cover property (disable iff (!presetn) irq_events[1]);

  c_irq_loss_of_frame :
  cover property (disable iff (!presetn) irq_events[2]);

  c_irq_sf_discard :
  cover property (disable iff (!presetn) irq_events[3]);

  c_irq_singularity :
  cover property (disable iff (!presetn) irq_events[4]);

  c_irq_seq_locked :
  cover property (disable iff (!presetn) irq_events[5]);

  c_irq_seq_timeout :
  cover property (disable iff (!presetn) irq_events[6]);

  c_irq_store_loss :
  cover property (disable iff (!presetn) irq_events[7]);

  c_irq_lock_loss :
  cover property (disable iff (!presetn) irq_events[8]);

  c_irq_commit_accepted :
  cover property (disable iff (!presetn) irq_events[9]);

  c_irq_alias_fix :
  cover property (disable iff (!presetn) irq_events[10]);

endmodule

bind pkd_ctrl pkd_ctrl_chk #(
    .LANES(LANES)
) u_pkd_ctrl_chk (
    .clk(clk),
    .aresetn(aresetn),
    .presetn(presetn),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .cfg_bank0(cfg_bank0),
    .cfg_bank1(cfg_bank1),
    .active_epoch(active_epoch),
    .commit_pending(commit_pending),
    .commit_start(commit_start),
    .commit_bank(commit_bank),
    .epoch_flip(epoch_flip),
    .commit_accepted(commit_accepted),
    .commit_error(commit_error),
    .divide_start(u_commit.divide_start),
    .divide_busy(u_commit.divide_busy),
    .datapath_pulses({
      tap_write,
      bank_reset,
      row_reload,
      row_shift,
      manual_alias_step,
      seq_restart_write
    }),
    .irq_events(u_regs.u_irq.irq_events),
    .irq_status(u_regs.u_irq.irq_status_reg),
    .counts(u_regs.u_counters.live_counts),
    .amounts({
      u_regs.u_counters.slip_amount,
      1'b0,
      u_regs.seq_alias_fix,
      1'b0,
      u_regs.sing_restart,
      1'b0,
      u_regs.seq_restart,
      1'b0,
      u_regs.sf_sent,
      u_regs.store_loss,
      1'b0,
      u_regs.commit_refused,
      1'b0,
      u_regs.commit_accepted,
      1'b0,
      u_regs.sf_discard,
      1'b0,
      u_regs.sync_lof
    }),
    .clears(u_regs.u_counters.clear_bits),
    .snapshot(u_regs.u_counters.snapshot_reg),
    .snapshot_take(u_regs.u_counters.snapshot_take),
    .seq_enable(seq_enable),
    .seq_restart_write(seq_restart_write),
    .sync_state(sync_state),
    .seq_state(seq_state),
    .seq_restart(seq_restart),
    .seq_eq_restart(seq_eq_restart),
    .seq_out_enable(seq_out_enable),
    .alias_step(seq_alias_step),
    .alias_step_down(seq_alias_down),
    .alias_down(alias_down),
    .seq_locked(seq_locked),
    .seq_timeout(seq_timeout),
    .seq_lock_loss(seq_lock_loss),
    .seq_alias_fix(seq_alias_fix),
    .seq_expired(u_seq.expired),
    .seq_fixes_spent(u_seq.fixes_spent),
    .seq_false_verdict(u_seq.verdict && alias_false),
    .tim_lock(tim_lock),
    .agc_settled(agc_settled),
    .eq_converged(eq_converged),
    .sync_enable_field(u_regs.sync_ctrl_reg[0]),
    .sync_enable(sync_enable)
);
