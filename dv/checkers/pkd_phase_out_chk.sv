// ============================================================================
// pkd_phase_out_chk.sv : row order and decision assertions for pkd_phase_out
// ============================================================================
`include "pkd_defines.vh"

module pkd_phase_out_chk #(
    parameter LANES = 16
) (
    input logic                  clk,
    input logic                  aresetn,
    input logic                  s_valid,
    input logic [`PKD_TAG_W-1:0] s_tag,
    input logic [          23:0] s_llr_scale,
    // Only the format is checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [`PKD_CFG_W-1:0] cfg_bank0,
    input logic [`PKD_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  m_valid,
    input logic [`PKD_TAG_W-1:0] m_tag,
    input logic [          23:0] m_llr_scale,
    input logic [  48*LANES-1:0] m_decision,
    input logic                  m_dd_valid
);

  localparam LEVEL_W = 11;
  localparam INDEX_W = 4;
  localparam AHEAD = (15 + LANES - 1) / LANES;
  localparam IN_FLIGHT = AHEAD + 18;
  localparam DEPTH = 64;
  localparam PTR_W = 6;
  localparam ROW_W = `PKD_TAG_W + 24;

  `include "pkd_em_levels.vh"

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Checks start with the first reset
  // ==========================================================================
  // The bookkeeping below only means something once a reset has cleared it,
  // so nothing is checked before the first reset. The start value is the
  // only one in the checker, which is never synthesized.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      reset_seen <= 1'b1;
    end
  end

  // ==========================================================================
  // Cycles since aresetn
  // ==========================================================================
  // A look back of n cycles is taken only once n edges have passed since the
  // reset, because a one-cycle reset leaves the values from before it there.
  logic [7:0] run_cycles;

  pkd_chk_run_cycles u_run_cycles (
      .clk    (clk),
      .aresetn(aresetn),
      .count  (run_cycles)
  );

  // ==========================================================================
  // Rows in order, none lost or repeated
  // ==========================================================================
  logic [ROW_W-1:0] rows_in[0:DEPTH-1];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [7:0] held;

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      held      <= '0;
    end else begin
      if (s_valid) begin
        rows_in[write_ptr] <= {s_tag, s_llr_scale};
        write_ptr <= write_ptr + 1'b1;
      end
      if (m_valid) begin
        read_ptr <= read_ptr + 1'b1;
      end
      held <= held + s_valid - m_valid;
    end
  end

  row_follows_input_order :
  assert property (disable iff (!aresetn || !reset_seen) m_valid |-> ({m_tag, m_llr_scale} == rows_in[read_ptr]));

  no_row_before_input :
  assert property (disable iff (!aresetn || !reset_seen) m_valid |-> (held != 8'd0));

  rows_held_bounded :
  assert property (disable iff (!aresetn || !reset_seen) 32'(held) <= IN_FLIGHT);

  // ==========================================================================
  // Decisions are points of each lane's format
  // ==========================================================================
  // Rows leave in arrival order, so the previous row at m_valid is the one
  // whose epoch the lanes before a superframe start keep.
  logic out_seen;
  logic [`PKD_GEN_W-1:0] out_last_gen;
  logic out_last_epoch;

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      out_seen       <= 1'b0;
      out_last_gen   <= '0;
      out_last_epoch <= 1'b0;
    end else if (m_valid) begin
      out_seen       <= 1'b1;
      out_last_gen   <= m_tag[`PKD_TAG_GEN];
      out_last_epoch <= m_tag[`PKD_TAG_EPOCH];
    end
  end

  logic out_previous_epoch;
  logic [LANES-1:0] out_lane_epoch;
  logic [2*LANES-1:0] out_format;
  logic decisions_on_grid;

  assign out_previous_epoch = (out_seen && (m_tag[`PKD_TAG_GEN] == out_last_gen))
      ? out_last_epoch : m_tag[`PKD_TAG_EPOCH];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      out_lane_epoch[lane] = (m_tag[`PKD_TAG_SF_START] && (lane < 32'(m_tag[`PKD_TAG_SF_LANE])))
          ? out_previous_epoch : m_tag[`PKD_TAG_EPOCH];
      out_format[2*lane+:2] = out_lane_epoch[lane] ? cfg_bank1[`PKD_CFG_FORMAT]
                                                   : cfg_bank0[`PKD_CFG_FORMAT];
    end
  end

  function automatic logic is_level(input logic [1:0] fmt, input logic [11:0] value);
    logic found;
    found = 1'b0;
    for (int k = 0; k < 16; k++) begin
      if ((k < (2 << fmt)) && ($signed(value) == 12'($signed(level_value(fmt, k[3:0]))))) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  always_comb begin
    decisions_on_grid = 1'b1;
    for (int element = 0; element < 2 * LANES; element++) begin
      if (!is_level(
              out_format[2*(element%LANES)+:2], m_decision[element*24+:12]
          ) || !is_level(
              out_format[2*(element%LANES)+:2], m_decision[element*24+12+:12]
          )) begin
        decisions_on_grid = 1'b0;
      end
    end
  end

  decision_is_constellation_point :
  assert property (disable iff (!aresetn || !reset_seen) m_valid |-> decisions_on_grid);

  // The DD error of a row follows it by a fixed six cycles, so none can
  // leave in the first six cycles after a reset.
  dd_error_follows_row :
  assert property (disable iff (!aresetn || !reset_seen)
      m_dd_valid |-> run_cycles >= 8'd6 && $past(m_valid, 6));

endmodule

bind pkd_phase_out pkd_phase_out_chk #(
    .LANES(LANES)
) u_pkd_phase_out_chk (
    .clk        (clk),
    .aresetn    (aresetn),
    .s_valid    (s_valid),
    .s_tag      (s_tag),
    .s_llr_scale(s_llr_scale),
    .cfg_bank0  (cfg_bank0),
    .cfg_bank1  (cfg_bank1),
    .m_valid    (m_valid),
    .m_tag      (m_tag),
    .m_llr_scale(m_llr_scale),
    .m_decision (m_decision),
    .m_dd_valid (m_dd_valid)
);
