// ============================================================================
// pkd_gearbox_formal.sv : gearbox order, lane rule and no-loss proof
// ============================================================================
`include "pkd_defines.vh"

module pkd_gearbox_formal #(
    parameter LANES = 4
) (
    input wire                        clk,
    input wire                        aresetn,
    input wire                        in_valid,
    input wire [                 1:0] count_drop,
    input wire [`PKD_SMP_CPX_W-1:0] junk
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam OUT_MAX = 2 * LANES - 1;
  localparam COUNT_W = $clog2(OUT_MAX + 1);
  localparam CPX_W = `PKD_SMP_CPX_W;
  localparam PAIR_W = 2 * CPX_W;
  localparam SEQ_W = 8;
  localparam LANE_BITS = $clog2(LANES);
  localparam POLS = `PKD_POLS;

  // ==========================================================================
  // Design
  // ==========================================================================
  // Every sample carries its polarization above its arrival number, so a
  // lost, repeated, reordered or crossed sample shows at the output. Slots past
  // the count carry a free value that must never reach a lane.
  wire [      COUNT_W-1:0] in_count = OUT_MAX[COUNT_W-1:0] - {{(COUNT_W - 2) {1'b0}}, count_drop};
  reg  [        SEQ_W-1:0] in_seq_reg;
  reg  [POLS*OUT_MAX*CPX_W-1:0] in_data;

  integer pol_index;
  integer slot_index;

  always @* begin
    for (pol_index = 0; pol_index < POLS; pol_index = pol_index + 1) begin
      for (slot_index = 0; slot_index < OUT_MAX; slot_index = slot_index + 1) begin
        if (slot_index < in_count) begin
          in_data[(pol_index*OUT_MAX+slot_index)*CPX_W+:CPX_W] = {
            {(CPX_W - SEQ_W - 1) {1'b0}}, pol_index[0], in_seq_reg + slot_index[SEQ_W-1:0]
          };
        end else begin
          in_data[(pol_index*OUT_MAX+slot_index)*CPX_W+:CPX_W] = junk;
        end
      end
    end
  end

  wire                          m_valid;
  wire [    `PKD_MAX_LANES-1:0] m_lane_valid;
  wire [       `PKD_LANE_W-1:0] m_head_lane;
  wire [          80*LANES-1:0] m_data;

  pkd_gearbox #(
      .LANES  (LANES),
      .OUT_MAX(OUT_MAX),
      .COUNT_W(COUNT_W)
  ) dut (
      .clk         (clk),
      .aresetn     (aresetn),
      .in_valid    (in_valid),
      .in_count    (in_count),
      .in_data     (in_data),
      .m_valid     (m_valid),
      .m_lane_valid(m_lane_valid),
      .m_head_lane (m_head_lane),
      .m_data      (m_data)
  );

  // ==========================================================================
  // Sample and symbol counts
  // ==========================================================================
  // beat_total follows each beat through the gearbox's two stages with the
  // number of samples accepted up to and including that beat.
  wire [SEQ_W-1:0] in_seq_next = in_seq_reg + {{(SEQ_W - COUNT_W) {1'b0}}, in_count};
  reg  [SEQ_W-1:0] beat_total_1_reg;
  reg  [SEQ_W-1:0] beat_total_2_reg;
  reg  [SEQ_W-1:0] out_symbol_reg;
  reg              reset_done_reg = 1'b0;
  reg              checking_reg = 1'b0;
  reg              first_reg = 1'b1;

  reg  [LANE_BITS:0] lane_total;
  integer lane_index;

  always @* begin
    lane_total = {(LANE_BITS + 1) {1'b0}};
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      lane_total = lane_total + {{LANE_BITS{1'b0}}, m_lane_valid[lane_index]};
    end
  end

  always @(posedge clk) begin
    first_reg <= 1'b0;
    checking_reg <= reset_done_reg;
    if (!aresetn) begin
      reset_done_reg   <= 1'b1;
      in_seq_reg       <= {SEQ_W{1'b0}};
      beat_total_1_reg <= {SEQ_W{1'b0}};
      beat_total_2_reg <= {SEQ_W{1'b0}};
      out_symbol_reg   <= {SEQ_W{1'b0}};
    end else begin
      if (in_valid) begin
        in_seq_reg <= in_seq_next;
      end
      beat_total_1_reg <= in_valid ? in_seq_next : in_seq_reg;
      beat_total_2_reg <= beat_total_1_reg;
      if (m_valid) begin
        out_symbol_reg <= out_symbol_reg + {{(SEQ_W - LANE_BITS - 1) {1'b0}}, lane_total};
      end
    end
  end

  wire checking = checking_reg;

  // Symbols sent up to and including this beat, against samples taken
  wire [SEQ_W-1:0] symbols_after = out_symbol_reg + {{(SEQ_W - LANE_BITS - 1) {1'b0}}, lane_total};
  wire [SEQ_W-1:0] samples_left = beat_total_2_reg - {symbols_after[SEQ_W-2:0], 1'b0};

  // ==========================================================================
  // Lane contents
  // ==========================================================================
  // position is a lane's place counted from the head lane, and a lane must be
  // valid exactly when its position is below the beat's symbol count.
  wire [LANES-1:0] lane_ok;

  genvar lane;
  genvar pol;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [LANE_BITS-1:0] LANE_INDEX = lane;

      wire [LANE_BITS-1:0] position = LANE_INDEX - m_head_lane[LANE_BITS-1:0];
      wire [SEQ_W-1:0] symbol = out_symbol_reg + {{(SEQ_W - LANE_BITS) {1'b0}}, position};
      wire [SEQ_W-1:0] first_seq = {symbol[SEQ_W-2:0], 1'b0};
      wire [SEQ_W-1:0] second_seq = {symbol[SEQ_W-2:0], 1'b1};
      wire expected_valid = {1'b0, position} < lane_total;
      wire [POLS-1:0] pair_ok;

      for (pol = 0; pol < POLS; pol = pol + 1) begin : g_pol
        localparam POL_BIT = pol;

        wire [PAIR_W-1:0] pair = m_data[(pol*LANES+lane)*PAIR_W+:PAIR_W];

        assign pair_ok[pol] = (pair[SEQ_W:0] == {POL_BIT[0], first_seq}) &&
            (pair[CPX_W+SEQ_W:CPX_W] == {POL_BIT[0], second_seq});
      end

      assign lane_ok[lane] = (m_lane_valid[lane] == expected_valid) &&
          (!expected_valid || (pair_ok == {POLS{1'b1}}));
    end
  endgenerate

  wire [SEQ_W-1:0] head_expected = out_symbol_reg & (LANES - 1);

  // ==========================================================================
  // Writer rule
  // ==========================================================================
  // The interpolator sends OUT_MAX - 2 to OUT_MAX samples a beat. The proof
  // takes immediate forms only, and simulation the concurrent forms below.
`ifdef FORMAL
  always @* begin
    if (first_reg) begin
      assume (!aresetn);
    end
    assume (count_drop <= 2'd2);
  end

  // ==========================================================================
  // Properties for the proof
  // ==========================================================================
  always @* begin
    if (checking) begin
      if (m_valid) begin
        assert (lane_ok == {LANES{1'b1}});
        assert ({{(SEQ_W - `PKD_LANE_W) {1'b0}}, m_head_lane} == head_expected);
        assert (samples_left <= {{(SEQ_W - 1) {1'b0}}, 1'b1});
      end else begin
        assert (m_lane_valid == {`PKD_MAX_LANES{1'b0}});
      end
      assert (m_lane_valid[`PKD_MAX_LANES-1:LANES] == {(`PKD_MAX_LANES - LANES) {1'b0}});
    end
  end
`else
  // ==========================================================================
  // Concurrent form for simulation
  // ==========================================================================
  count_in_range :
  assume property (@(posedge clk) count_drop <= 2'd2);

  lanes_in_order :
  assert property (@(posedge clk) disable iff (!checking) m_valid |-> lane_ok == {LANES{1'b1}});

  head_follows_lane_rule :
  assert property (@(posedge clk) disable iff (!checking)
      m_valid |-> {{(SEQ_W - `PKD_LANE_W) {1'b0}}, m_head_lane} == head_expected);

  no_symbol_lost :
  assert property (@(posedge clk) disable iff (!checking)
      m_valid |-> samples_left <= {{(SEQ_W - 1) {1'b0}}, 1'b1});

  lanes_idle_without_beat :
  assert property (@(posedge clk) disable iff (!checking)
      !m_valid |-> m_lane_valid == {`PKD_MAX_LANES{1'b0}});

  lanes_past_build_idle :
  assert property (@(posedge clk) disable iff (!checking)
      m_lane_valid[`PKD_MAX_LANES-1:LANES] == {(`PKD_MAX_LANES - LANES) {1'b0}});
`endif

endmodule
