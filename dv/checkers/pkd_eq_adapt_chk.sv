// ============================================================================
// pkd_eq_adapt_chk.sv : tap bank assertions
// ============================================================================
`include "pkd_defines.vh"

module pkd_eq_adapt_chk (
    input logic                                      clk,
    input logic                                      aresetn,
    input logic [                               3:0] tap_count,
    // The output and input fields do not decide whether an address exists.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [                               7:0] tap_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                      tap_write,
    input logic [                              31:0] tap_rdata,
    input logic                                      row_shift,
    input logic                                      row_reload,
    input logic                                      bank_reset,
    input logic [4*`PKD_MAX_TAPS*`PKD_TAP_CPX_W-1:0] taps,
    input logic [  8*`PKD_MAX_TAPS*`PKD_EQ_TAP_FRAC_W-1:0] taps_frac,
    input logic                                      taps_load,
    input logic                                      s_valid,
    input logic                                      y_valid,
    input logic                                      seq_restart,
    input logic                                      sing_restart,
    input logic                                      sing_detect,
    input logic                                      delta_valid,
    input logic [                `PKD_EQ_MODE_W-1:0] mode,
    input logic [                `PKD_EQ_MODE_W-1:0] mode_prev,
    input logic                                      st_valid,
    input logic [                    `PKD_TAG_W-1:0] st_tag,
    input logic                                      late_valid,
    input logic [                `PKD_MAX_LANES-1:0] late_lane_valid,
    input logic [                   `PKD_LANE_W-1:0] late_head
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int TAPS = `PKD_MAX_TAPS;
  localparam int CENTRE = (TAPS - 1) / 2;
  localparam int REQUEST_LATENCY = 2;
  localparam int RELOAD_LATENCY = 10;
  localparam int DETECT_LATENCY = 9;
  localparam int FILTER_LATENCY = 7;
  localparam logic [31:0] TAP_ONE = 32'd16384;
  localparam int FRAC_W = `PKD_EQ_TAP_FRAC_W;
  localparam logic [FRAC_W-1:0] FRAC_HALF = 1 << (FRAC_W - 1);

  // ==========================================================================
  // Window and reset state
  // ==========================================================================
  logic [3:0] half_span;
  logic outside_nonzero;
  logic outside_guarded;
  logic is_reset_bank;
  logic guard_half;

  assign half_span = (tap_count - 4'd1) >> 1;

  always_comb begin
    outside_nonzero = 1'b0;
    outside_guarded = 1'b0;
    is_reset_bank   = 1'b1;
    guard_half      = 1'b1;
    for (int filter = 0; filter < 4; filter++) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        logic [31:0] value;
        logic [2*FRAC_W-1:0] guard;
        value = taps[(filter*TAPS+tap)*32+:32];
        guard = taps_frac[(filter*TAPS+tap)*2*FRAC_W+:2*FRAC_W];
        if (guard != {FRAC_HALF, FRAC_HALF}) begin
          guard_half = 1'b0;
        end
        if ((tap + int'(half_span) < CENTRE || tap > CENTRE + int'(half_span)) && value != '0) begin
          outside_nonzero = 1'b1;
        end
        if ((tap + int'(half_span) < CENTRE || tap > CENTRE + int'(half_span)) &&
            guard != {FRAC_HALF, FRAC_HALF}) begin
          outside_guarded = 1'b1;
        end
        if ((filter == 0 || filter == 3) && tap == CENTRE) begin
          if (value != TAP_ONE) is_reset_bank = 1'b0;
        end else if (value != '0) begin
          is_reset_bank = 1'b0;
        end
      end
    end
  end

  wire valid_address = (tap_addr[7:6] == 2'b00) && (tap_addr[3:0] != 4'hF);

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_change_loads :
  assert property (@(posedge clk) disable iff (!aresetn)
      $past(aresetn) && !$stable(taps) |-> taps_load);

  // The mask follows a change of the tap count one cycle later.
  a_window_zero :
  assert property (@(posedge clk) disable iff (!aresetn)
      $past(aresetn) && $stable(tap_count) |-> !outside_nonzero);

  // A masked tap keeps no guard bits, so it comes back exactly zero.
  a_window_guard_half :
  assert property (@(posedge clk) disable iff (!aresetn)
      $past(aresetn) && $stable(tap_count) |-> !outside_guarded);

  a_write_loads :
  assert property (@(posedge clk) disable iff (!aresetn)
      tap_write && valid_address |-> ##REQUEST_LATENCY taps_load);

  a_shift_loads :
  assert property (@(posedge clk) disable iff (!aresetn) row_shift |-> ##REQUEST_LATENCY taps_load);

  a_reload_loads :
  assert property (@(posedge clk) disable iff (!aresetn) row_reload |-> ##RELOAD_LATENCY taps_load);

  a_reset_bank :
  assert property (@(posedge clk) disable iff (!aresetn)
      bank_reset |-> ##REQUEST_LATENCY taps_load && is_reset_bank && guard_half);

  // ==========================================================================
  // Adaptation
  // ==========================================================================
  // The blind terms find their outputs by a fixed delay.
  a_output_delay :
  assert property (@(posedge clk) disable iff (!aresetn)
      ##FILTER_LATENCY y_valid == $past(s_valid, FILTER_LATENCY));

  a_update_loads :
  assert property (@(posedge clk) disable iff (!aresetn) delta_valid |=> taps_load);

  a_frozen_quiet :
  assert property (@(posedge clk) disable iff (!aresetn)
      mode == `PKD_EQ_MODE_FROZEN && mode_prev == `PKD_EQ_MODE_FROZEN |-> !delta_valid);

  a_detect_blind :
  assert property (@(posedge clk) disable iff (!aresetn)
      $past(aresetn) && sing_detect |-> $past(mode == `PKD_EQ_MODE_CMA || mode == `PKD_EQ_MODE_RDE));

  a_detect_reloads :
  assert property (@(posedge clk) disable iff (!aresetn)
      sing_detect |-> ##DETECT_LATENCY taps_load);

  a_restart_shows :
  assert property (@(posedge clk) disable iff (!aresetn) sing_restart |-> taps_load);

  a_seq_restart_bank :
  assert property (@(posedge clk) disable iff (!aresetn)
      seq_restart |-> ##REQUEST_LATENCY taps_load && is_reset_bank);

  // A beat at the store input is the T/2 beat of REG_DELAY cycles before. A
  // beat without one is legal and simply gets no regressor.
  a_store_beat_aligned :
  assert property (@(posedge clk) disable iff (!aresetn)
      st_valid && late_valid |-> (late_lane_valid == st_tag[`PKD_TAG_LANE_VALID]) &&
      (late_head == st_tag[`PKD_TAG_HEAD_LANE]));

  a_read_invalid_zero :
  assert property (@(posedge clk) disable iff (!aresetn) !valid_address |=> tap_rdata == '0);

  // ==========================================================================
  // Coverage of the two singularity rules
  // ==========================================================================
  c_sing_correlation_rule :
  cover property (@(posedge clk) disable iff (!aresetn) sing_detect);

  c_sing_training_rule :
  cover property (@(posedge clk) disable iff (!aresetn) sing_restart);

endmodule

bind pkd_eq_adapt pkd_eq_adapt_chk u_eq_adapt_chk (
    .clk       (clk),
    .aresetn   (aresetn),
    .tap_count (cfg_active[`PKD_CFG_EQ_TAPS]),
    .tap_addr  (tap_addr),
    .tap_write (tap_write),
    .tap_rdata (tap_rdata),
    .row_shift (row_shift),
    .row_reload(row_reload),
    .bank_reset(bank_reset),
    .taps        (taps),
    .taps_frac   (frac_reg),
    .taps_load   (taps_load),
    .s_valid     (s_valid),
    .y_valid     (y_valid),
    .seq_restart (seq_restart),
    .sing_restart(sing_restart),
    .sing_detect (sing_detect),
    .delta_valid (delta_valid),
    .mode        (mode_reg),
    .mode_prev   (mode_prev_reg),
    .st_valid    (st_valid),
    .st_tag      (st_tag),
    .late_valid  (u_store_reg.late_valid),
    .late_lane_valid(u_store_reg.late_lane_valid),
    .late_head   (u_store_reg.late_head)
);
