// ============================================================================
// pkd_eq_bench.sv : equalizer filter with its tap bank
// ============================================================================
`include "pkd_defines.vh"

module pkd_eq_bench #(
    parameter LANES = 16
) (
    input wire clk,
    input wire aresetn,

    input wire                      s_valid,
    input wire [`PKD_MAX_LANES-1:0] s_lane_valid,
    input wire [   `PKD_LANE_W-1:0] s_head_lane,
    input wire [      80*LANES-1:0] s_data,

    output wire                      m_valid,
    output wire [`PKD_MAX_LANES-1:0] m_lane_valid,
    output wire [   `PKD_LANE_W-1:0] m_head_lane,
    output wire [      48*LANES-1:0] m_data,

    input  wire [`PKD_CFG_W-1:0] cfg_active,
    input  wire [           7:0] tap_addr,
    input  wire [          31:0] tap_wdata,
    input  wire                  tap_write,
    output wire [          31:0] tap_rdata,
    input  wire                  row_shift,
    input  wire [           3:0] row_shift_symbols,
    input  wire                  row_reload,
    input  wire                  bank_reset,

    output wire [4*`PKD_MAX_TAPS*`PKD_TAP_CPX_W-1:0] taps,
    output wire                                      taps_load,

    input  wire [                 2:0] seq_state,
    input  wire                        seq_restart,
    input  wire                        seq_eq_restart,
    input  wire [  `PKD_EQ_CTRL_W-1:0] eq_ctrl,
    input  wire [  `PKD_EQ_STEP_W-1:0] eq_step,
    input  wire [ `PKD_EQ_BLOCK_W-1:0] eq_block,
    input  wire [  `PKD_EQ_SING_W-1:0] eq_sing,
    input  wire [  `PKD_EQ_CONV_W-1:0] eq_conv,
    input  wire [                 4:0] eq_dd_track,
    input  wire [                 7:0] eq_dd_settle,
    output wire [                31:0] eq_status,
    output wire [                31:0] eq_conv_status,
    output wire                        eq_converged,
    input  wire                        sync_same_training,
    output wire                        sing_restart,
    input  wire                        dd_valid,
    input  wire                        dd_pilot,
    input  wire [`PKD_EQ_ERROR_BUS_W-1:0] dd_error,
    input  wire [     `PKD_EQ_REG_W-1:0] dd_regressor,
    input  wire                        st_valid,
    input  wire [     `PKD_TAG_W-1:0]  st_tag,
    output wire                        st_reg_valid,
    output wire [  `PKD_EQ_REG_W-1:0]  st_regressor
);

  wire [48*LANES-1:0] symbols;
  wire                symbols_valid;

  assign m_data  = symbols;
  assign m_valid = symbols_valid;

  // --------------------------------------------------------------------------
  // Tap bank
  // --------------------------------------------------------------------------
  pkd_eq_adapt #(
      .LANES(LANES)
  ) u_eq_adapt (
      .clk              (clk),
      .aresetn          (aresetn),
      .cfg_active       (cfg_active),
      .tap_addr         (tap_addr),
      .tap_wdata        (tap_wdata),
      .tap_write        (tap_write),
      .tap_rdata        (tap_rdata),
      .row_shift        (row_shift),
      .row_shift_symbols(row_shift_symbols),
      .row_reload       (row_reload),
      .bank_reset       (bank_reset),
      .taps             (taps),
      .taps_load        (taps_load),
      .s_valid          (s_valid),
      .s_lane_valid     (s_lane_valid),
      .s_head_lane      (s_head_lane),
      .s_data           (s_data),
      .y_valid          (symbols_valid),
      .y_data           (symbols),
      .seq_state        (seq_state),
      .seq_restart      (seq_restart),
      .seq_eq_restart   (seq_eq_restart),
      .eq_ctrl          (eq_ctrl),
      .eq_step          (eq_step),
      .eq_block         (eq_block),
      .eq_sing          (eq_sing),
      .eq_conv          (eq_conv),
      .eq_dd_track      (eq_dd_track),
      .eq_dd_settle     (eq_dd_settle),
      .eq_status        (eq_status),
      .eq_conv_status   (eq_conv_status),
      .eq_converged     (eq_converged),
      .sync_same_training(sync_same_training),
      .sing_restart     (sing_restart),
      .dd_valid         (dd_valid),
      .dd_pilot         (dd_pilot),
      .dd_error         (dd_error),
      .dd_regressor     (dd_regressor),
      .st_valid         (st_valid),
      .st_tag           (st_tag),
      .st_reg_valid     (st_reg_valid),
      .st_regressor     (st_regressor)
  );

  // --------------------------------------------------------------------------
  // Filter
  // --------------------------------------------------------------------------
  pkd_mimo_eq #(
      .LANES(LANES)
  ) u_mimo_eq (
      .clk         (clk),
      .aresetn     (aresetn),
      .s_valid     (s_valid),
      .s_lane_valid(s_lane_valid),
      .s_head_lane (s_head_lane),
      .s_data      (s_data),
      .taps        (taps),
      .taps_load   (taps_load),
      .m_valid     (symbols_valid),
      .m_lane_valid(m_lane_valid),
      .m_head_lane (m_head_lane),
      .m_data      (symbols)
  );

endmodule
