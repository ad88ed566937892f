// ============================================================================
// pkd_ctrl_commit_formal.sv : commit rule and settings bank proof
// ============================================================================
`include "pkd_defines.vh"

module pkd_ctrl_commit_formal #(
    parameter LANES = 16
) (
    input wire        clk,
    input wire        aresetn,
    input wire        presetn,
    input wire        commit_write,
    input wire [ 8:0] set_p,
    input wire [11:0] set_m,
    input wire [ 1:0] set_format,
    input wire [ 2:0] set_k,
    input wire [ 1:0] set_em_iter,
    input wire [ 1:0] set_em_cand,
    input wire [ 4:0] set_ma_len,
    input wire [ 3:0] set_eq_taps,
    input wire [23:0] set_pn_var,
    input wire        epoch_flip,
    input wire        out_epoch,
    input wire        gains_busy,
    input wire [ 1:0] sync_state
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam CFG_W = `PKD_CFG_W;

  // ==========================================================================
  // Design
  // ==========================================================================
  wire [CFG_W-1:0] cfg_bank0;
  wire [CFG_W-1:0] cfg_bank1;
  wire             active_epoch;
  wire             commit_pending;
  wire             commit_start;
  wire             commit_bank;
  wire             status_held;
  wire             status_busy;
  wire [      7:0] commit_error;
  wire             commit_accepted;
  wire             commit_refused;

  pkd_ctrl_commit #(
      .LANES(LANES)
  ) dut (
      .clk            (clk),
      .aresetn        (aresetn),
      .presetn        (presetn),
      .commit_write   (commit_write),
      .set_p          (set_p),
      .set_m          (set_m),
      .set_format     (set_format),
      .set_k          (set_k),
      .set_em_iter    (set_em_iter),
      .set_em_cand    (set_em_cand),
      .set_ma_len     (set_ma_len),
      .set_eq_taps    (set_eq_taps),
      .set_pn_var     (set_pn_var),
      .epoch_flip     (epoch_flip),
      .out_epoch      (out_epoch),
      .gains_busy     (gains_busy),
      .sync_state     (sync_state),
      .cfg_bank0      (cfg_bank0),
      .cfg_bank1      (cfg_bank1),
      .active_epoch   (active_epoch),
      .commit_pending (commit_pending),
      .commit_start   (commit_start),
      .commit_bank    (commit_bank),
      .status_held    (status_held),
      .status_busy    (status_busy),
      .commit_error   (commit_error),
      .commit_accepted(commit_accepted),
      .commit_refused (commit_refused)
  );

  // ==========================================================================
  // Range rules of a set
  // ==========================================================================
  // The rules on L = M·P and on the capacity need multipliers, which keep the
  // induction from finishing, so the proof takes the field ranges and the
  // checker covers the rest in simulation.
  function automatic set_in_range(input [CFG_W-1:0] set);
    reg [8:0] p;
    reg [2:0] k;
    reg [3:0] taps;
    begin
      p            = set[`PKD_CFG_P];
      k            = set[`PKD_CFG_K];
      taps         = set[`PKD_CFG_EQ_TAPS];
      set_in_range = (p >= `PKD_P_MIN) && (p <= `PKD_P_MAX) && (k >= 3'd1) && (k <= 3'd4) &&
          (set[`PKD_CFG_EM_CAND] != 2'd3) && (set[`PKD_CFG_MA_LEN] != 5'd0) &&
          (taps >= 4'd3) && taps[0];
    end
  endfunction

  // ==========================================================================
  // Previous cycle and commit record
  // ==========================================================================
  // checked_reg is set by an accepted check and cleared by the next flip, so
  // a change of epoch without it has no checked commit behind it.
  wire [CFG_W-1:0] active_bank = active_epoch ? cfg_bank1 : cfg_bank0;
  wire [CFG_W-1:0] free_bank = active_epoch ? cfg_bank0 : cfg_bank1;

  reg              first_reg = 1'b1;
  reg              checking_reg = 1'b0;
  reg              past_aresetn_reg;
  reg              past_flip_reg;
  reg              past_epoch_reg;
  reg  [CFG_W-1:0] past_active_reg;
  reg  [CFG_W-1:0] past_free_reg;
  reg              checked_reg;
  reg              past_checked_reg;

  always @(posedge clk) begin
    first_reg        <= 1'b0;
    checking_reg     <= !first_reg;
    past_aresetn_reg <= aresetn;
    past_flip_reg    <= epoch_flip;
    past_epoch_reg   <= active_epoch;
    past_active_reg  <= active_bank;
    past_free_reg    <= free_bank;
    past_checked_reg <= checked_reg || commit_start;
    if (!aresetn) begin
      checked_reg <= 1'b0;
    end else if (commit_start) begin
      checked_reg <= 1'b1;
    end else if (epoch_flip) begin
      checked_reg <= 1'b0;
    end
  end

  // A cycle that follows a cycle out of datapath reset
  wire running = checking_reg && past_aresetn_reg && aresetn;
  wire epoch_changed = (active_epoch != past_epoch_reg);

  // ==========================================================================
  // Frame sync rule
  // ==========================================================================
  // Frame sync pulses epoch_flip only at a superframe start while a commit is
  // pending. The proof takes immediate forms only, as the FIFO proofs do.
`ifdef FORMAL
  always @* begin
    if (first_reg) begin
      assume (!aresetn);
      assume (!presetn);
    end
    if (epoch_flip) begin
      assume (commit_pending);
    end
  end

  // ==========================================================================
  // Properties for the proof
  // ==========================================================================
  always @* begin
    if (running) begin
      if (epoch_changed) begin
        assert (past_flip_reg);
        assert (past_checked_reg);
      end
      if (!epoch_changed) begin
        assert (active_bank == past_active_reg);
      end
      if (!epoch_changed && (free_bank != past_free_reg)) begin
        assert (commit_start && commit_accepted && (commit_error == 8'd0));
      end
    end
    if (checking_reg) begin
      // Steps of the check, which make the properties inductive
      if (dut.state_reg != 2'd0) begin
        assert (!commit_pending);
      end
      if (commit_pending) begin
        assert (checked_reg || commit_start);
      end
      if (commit_start) begin
        assert (commit_pending);
      end
      assert (set_in_range(dut.accepted_reg));
      assert (set_in_range(cfg_bank0));
      assert (set_in_range(cfg_bank1));
      if (commit_start) begin
        assert (commit_bank != active_epoch);
      end

      // The divider runs only in DIVIDE, so every check finds it idle
      if (dut.state_reg != 2'd2) begin
        assert (!dut.divide_busy);
      end
      if ((dut.state_reg == 2'd0) || (dut.state_reg == 2'd1)) begin
        assert (!dut.divide_done);
      end
      if (dut.state_reg == 2'd2) begin
        assert (dut.divide_busy || dut.divide_done);
      end
    end
  end

`else
  // ==========================================================================
  // Concurrent form for simulation
  // ==========================================================================
  flip_only_when_pending :
  assume property (@(posedge clk) disable iff (!aresetn) epoch_flip |-> commit_pending);

  epoch_changes_at_flip :
  assert property (@(posedge clk) disable iff (!checking_reg || !aresetn)
      $past(aresetn) && epoch_changed |-> $past(epoch_flip));

  epoch_changes_after_checked_commit :
  assert property (@(posedge clk) disable iff (!checking_reg || !aresetn)
      $past(aresetn) && epoch_changed |-> past_checked_reg);

  active_bank_stable :
  assert property (@(posedge clk) disable iff (!checking_reg || !aresetn)
      $past(aresetn) && !epoch_changed |-> active_bank == $past(active_bank));

  free_bank_from_accepted_check :
  assert property (@(posedge clk) disable iff (!checking_reg || !aresetn)
      $past(aresetn) && !epoch_changed && (free_bank != $past(free_bank))
      |-> commit_start && commit_accepted && (commit_error == 8'd0));

  banks_in_range :
  assert property (@(posedge clk) disable iff (!checking_reg)
      set_in_range(dut.accepted_reg) && set_in_range(cfg_bank0) && set_in_range(cfg_bank1));

  start_targets_free_bank :
  assert property (@(posedge clk) disable iff (!checking_reg)
      commit_start |-> commit_bank != active_epoch);

  divider_idle_outside_divide :
  assert property (@(posedge clk) disable iff (!checking_reg)
      (dut.state_reg != 2'd2) |-> !dut.divide_busy);

  divider_runs_in_divide :
  assert property (@(posedge clk) disable iff (!checking_reg)
      (dut.state_reg == 2'd2) |-> dut.divide_busy || dut.divide_done);
`endif

endmodule
