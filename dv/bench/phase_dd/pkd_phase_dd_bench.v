// ============================================================================
// pkd_phase_dd_bench.v : slicers of one row feeding the DD error
// ============================================================================
`include "pkd_defines.vh"

module pkd_phase_dd_bench #(
    parameter LANES = 16
) (
    input wire clk,
    input wire aresetn,

    input  wire [  `PKD_POLS*LANES*`PKD_PHASE_W-1:0] slice_neg_phase,
    input  wire [`PKD_POLS*LANES*`PKD_SYM_CPX_W-1:0] slice_symbol,
    input  wire [                       2*LANES-1:0] slice_format,
    output wire [`PKD_POLS*LANES*`PKD_SYM_CPX_W-1:0] derotated,
    output wire [`PKD_POLS*LANES*`PKD_SYM_CPX_W-1:0] decision,

    input  wire                           s_valid,
    input  wire [           32*LANES-1:0] s_phase,
    input  wire [         `PKD_TAG_W-1:0] s_tag,
    input  wire                           s_reg_valid,
    input  wire [      `PKD_EQ_REG_W-1:0] s_regressor,
    input  wire [                   15:0] s_reg_phase,
    input  wire [                    1:0] sync_hypothesis,
    input  wire [                    5:0] ref_scale,
    output wire                           m_dd_valid,
    output wire                           m_dd_pilot,
    output wire [`PKD_EQ_ERROR_BUS_W-1:0] m_dd_error,
    output wire [      `PKD_EQ_REG_W-1:0] m_dd_regressor
);

  // --------------------------------------------------------------------------
  // Slicers
  // --------------------------------------------------------------------------
  localparam CPX_W = `PKD_SYM_CPX_W;
  localparam PHASE_W = `PKD_PHASE_W;

  genvar pol;
  genvar lane;

  generate
    for (pol = 0; pol < `PKD_POLS; pol = pol + 1) begin : g_pol
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam ELEMENT = pol * LANES + lane;

        pkd_phase_slice u_slice (
            .clk      (clk),
            .neg_phase(slice_neg_phase[ELEMENT*PHASE_W+:PHASE_W]),
            .symbol   (slice_symbol[ELEMENT*CPX_W+:CPX_W]),
            .format   (slice_format[2*lane+:2]),
            .derotated(derotated[ELEMENT*CPX_W+:CPX_W]),
            .decision (decision[ELEMENT*CPX_W+:CPX_W])
        );
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Decision-directed error
  // --------------------------------------------------------------------------
  pkd_phase_dd #(
      .LANES(LANES)
  ) u_dd (
      .clk            (clk),
      .aresetn        (aresetn),
      .s_valid        (s_valid),
      .s_data         (derotated),
      .s_decision     (decision),
      .s_phase        (s_phase),
      .s_tag          (s_tag),
      .s_reg_valid    (s_reg_valid),
      .s_regressor    (s_regressor),
      .s_reg_phase    (s_reg_phase),
      .sync_hypothesis(sync_hypothesis),
      .ref_scale      (ref_scale),
      .m_dd_valid     (m_dd_valid),
      .m_dd_pilot     (m_dd_pilot),
      .m_dd_error     (m_dd_error),
      .m_dd_regressor (m_dd_regressor)
  );

endmodule
