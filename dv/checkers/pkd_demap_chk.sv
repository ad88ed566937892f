// ============================================================================
// pkd_demap_chk.sv : output stream and output FIFO assertions
// ============================================================================
`include "pkd_defines.vh"

module pkd_demap_chk #(
    parameter LANES = 16
) (
    input logic                    clk,
    input logic                    aresetn,
    input logic [    80*LANES-1:0] m_axis_tdata,
    input logic [`PKD_TUSER_W-1:0] m_axis_tuser,
    input logic                    m_axis_tlast,
    input logic                    m_axis_tvalid,
    input logic                    m_axis_tready,
    input logic                    sf_discard,
    input logic                    fifo_valid,
    input logic [             4:0] fifo_count,
    input logic                    stage_open,
    input logic [            31:0] discards_owed,
    input logic                    start_lost,
    input logic                    sf_sent,
    input logic [             1:0] pilot_slip,
    input logic                    n0_update,
    input logic [            23:0] n0_update_value,
    input logic [            23:0] n0_estimate,
    input logic                    n0_estimate_valid,
    input logic                    divider_start,
    input logic [             4:0] divider_busy,
    input logic                    monitor_pilot
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int FIFO_DEPTH = 16;

  // ==========================================================================
  // Beat fields
  // ==========================================================================
  wire         accepted = m_axis_tvalid && m_axis_tready;
  wire  [15:0] lane_valid = m_axis_tuser[`PKD_TUSER_LANE_VALID];
  wire  [15:0] pilot = m_axis_tuser[`PKD_TUSER_PILOT];
  wire         sf_start = m_axis_tuser[`PKD_TUSER_SF_START];
  wire         discard = m_axis_tuser[`PKD_TUSER_DISCARD];

  logic        invalid_lane_nonzero;

  always_comb begin
    invalid_lane_nonzero = 1'b0;
    for (int pol = 0; pol < 2; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (!lane_valid[lane] && m_axis_tdata[(pol*LANES+lane)*40+:40] != '0) begin
          invalid_lane_nonzero = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Superframe bracketing
  // ==========================================================================
  // Set from a beat with sf_start up to the beat with tlast.
  logic in_superframe_reg;

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      in_superframe_reg <= 1'b0;
    end else if (accepted) begin
      if (m_axis_tlast) begin
        in_superframe_reg <= 1'b0;
      end else if (sf_start) begin
        in_superframe_reg <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_hold_while_stalled :
  assert property (@(posedge clk) disable iff (!aresetn)
      m_axis_tvalid && !m_axis_tready |=>
      m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ));

  a_no_output_in_reset :
  assert property (@(posedge clk) !aresetn |-> !m_axis_tvalid);

  // Checked in reset too, because the FIFO's output registers hold their
  // beat into the first reset cycle.
  a_markers_zero_between_beats :
  assert property (@(posedge clk) !m_axis_tvalid |-> m_axis_tuser == '0 && !m_axis_tlast);

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!aresetn) fifo_count <= 5'(FIFO_DEPTH));

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!aresetn)
      fifo_valid |-> fifo_count < 5'(FIFO_DEPTH));

  a_fifo_output_has_entry :
  assert property (@(posedge clk) disable iff (!aresetn) m_axis_tvalid |-> fifo_count != '0);

  // A superframe that started must end in tlast before the next one starts.
  a_superframe_ends :
  assert property (@(posedge clk) disable iff (!aresetn)
      accepted && sf_start |-> !in_superframe_reg);

  a_discard_beat :
  assert property (@(posedge clk) disable iff (!aresetn)
      m_axis_tvalid && discard |->
      m_axis_tlast && lane_valid == '0 && pilot == '0 && !sf_start && m_axis_tdata == '0);

  a_discard_written :
  assert property (@(posedge clk) disable iff (!aresetn)
      $past(aresetn) && sf_discard |-> $past(fifo_valid) && $past(fifo_count) < 5'(FIFO_DEPTH));

  // A discard beat owed for a superframe discarded whole is written before any
  // later superframe opens.
  a_nothing_owed_while_open :
  assert property (@(posedge clk) disable iff (!aresetn) stage_open |-> discards_owed == '0);

  a_lost_start_owes_beat :
  assert property (@(posedge clk) disable iff (!aresetn)
      start_lost && discards_owed != '1 |=> discards_owed != '0);

  c_start_lost :
  cover property (@(posedge clk) disable iff (!aresetn) start_lost);

  c_owed_beat_written :
  cover property (@(posedge clk) disable iff (!aresetn)
      !stage_open && discards_owed != '0 && fifo_valid);

  a_pilot_in_lanes :
  assert property (@(posedge clk) disable iff (!aresetn)
      m_axis_tvalid |-> (pilot & ~lane_valid) == '0);

  a_invalid_lanes_zero :
  assert property (@(posedge clk) disable iff (!aresetn) m_axis_tvalid |-> !invalid_lane_nonzero);

  // ==========================================================================
  // Monitors
  // ==========================================================================
  a_sf_sent :
  assert property (@(posedge clk) disable iff (!aresetn)
      $past(aresetn) |-> sf_sent == $past(accepted && m_axis_tlast && !discard));

  // A window spans at least 64 pilots, so the dividers are idle at a start.
  a_divider_idle :
  assert property (@(posedge clk) disable iff (!aresetn) divider_start |-> divider_busy == '0);

  a_update_spacing :
  assert property (@(posedge clk) disable iff (!aresetn) n0_update |=> !n0_update [* 63]);

  a_estimate_range :
  assert property (@(posedge clk) disable iff (!aresetn)
      n0_update |=> n0_estimate_valid && n0_estimate == $past(n0_update_value) && n0_estimate != '0);

  a_slip_from_pilot :
  assert property (@(posedge clk) disable iff (!aresetn) pilot_slip != '0 |-> monitor_pilot);

  c_pilot_slip :
  cover property (@(posedge clk) disable iff (!aresetn) pilot_slip != '0);

  c_n0_update :
  cover property (@(posedge clk) disable iff (!aresetn) n0_update);

endmodule

bind pkd_demap pkd_demap_chk #(
    .LANES(LANES)
) u_demap_chk (
    .clk          (clk),
    .aresetn      (aresetn),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .sf_discard   (sf_discard),
    .fifo_valid       (fifo_valid),
    .fifo_count       (fifo_count),
    .stage_open       (u_out_stage.open_reg),
    .discards_owed    (u_out_stage.owed_reg),
    .start_lost       (u_out_stage.start_lost),
    .sf_sent          (sf_sent),
    .pilot_slip       (pilot_slip),
    .n0_update        (n0_update),
    .n0_update_value  (n0_update_value),
    .n0_estimate      (n0_estimate),
    .n0_estimate_valid(n0_estimate_valid),
    .divider_start    (u_mon.start_reg),
    .divider_busy     (u_mon.div_busy),
    .monitor_pilot    (u_mon.r5_pilot)
);
