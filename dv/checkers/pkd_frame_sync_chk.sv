// ============================================================================
// pkd_frame_sync_chk.sv : frame sync handshake, tag and lock assertions
// ============================================================================
`include "pkd_defines.vh"

// The checker reads only the bits and fields that it checks.
/* verilator lint_off UNUSEDSIGNAL */
module pkd_frame_sync_chk #(
    parameter LANES = 16
) (
    input wire                      clk,
    input wire                      aresetn,
    input wire                      s_valid,
    input wire [   `PKD_LANE_W-1:0] s_head_lane,
    input wire [              19:0] next_symbol,
    input wire                      m_valid,
    input wire [    `PKD_TAG_W-1:0] m_tag,
    input wire [    `PKD_CFG_W-1:0] cfg_bank0,
    input wire [    `PKD_CFG_W-1:0] cfg_bank1,
    input wire                      commit_pending,
    input wire                      epoch_flip,
    input wire [               1:0] sync_state,
    input wire                      sync_enable,
    input wire [               3:0] sync_xy_offset,
    input wire                      sync_lof,
    input wire                      pass_valid,
    input wire [       8*LANES-1:0] pass_bits,
    input wire                      start_confirm,
    input wire [               1:0] event_hyp,
    input wire [              19:0] event_symbol,
    input wire                      pilot_search,
    input wire [              19:0] pilot_symbol,
    input wire [19-$clog2(LANES):0] late_index,
    input wire                      armed,
    input wire                      tag_beat_valid,
    input wire [              19:0] tag_beat_symbol,
    input wire [              19:0] arm_symbol
);

  // ==========================================================================
  // Local state
  // ==========================================================================
  localparam POS_W = $clog2(LANES);
  localparam LATENCY = 6;

  // Cycles since the end of reset, saturated past the pipeline depth.
  reg [3:0] settled_reg;
  always @(posedge clk) begin
    if (!aresetn) begin
      settled_reg <= 4'd0;
    end else if (settled_reg != 4'd15) begin
      settled_reg <= settled_reg + 4'd1;
    end
  end
  wire settled = (settled_reg > LATENCY);

  // Tag fields
  wire [15:0] lane_valid = m_tag[`PKD_TAG_LANE_VALID];
  wire [3:0] head = m_tag[`PKD_TAG_HEAD_LANE];
  wire tag_sync = m_tag[`PKD_TAG_SYNC];
  wire sf_start = m_tag[`PKD_TAG_SF_START];
  wire [3:0] sf_lane = m_tag[`PKD_TAG_SF_LANE];
  wire grid = m_tag[`PKD_TAG_GRID];
  wire [3:0] grid_lane = m_tag[`PKD_TAG_GRID_LANE];
  wire [1:0] grid_sym_x = m_tag[`PKD_TAG_GRID_SYM_X];
  wire [1:0] grid_sym_y = m_tag[`PKD_TAG_GRID_SYM_Y];
  wire [7:0] block_ofs = m_tag[`PKD_TAG_BLOCK_OFS];
  wire [9:0] block_seq = m_tag[`PKD_TAG_BLOCK_SEQ];
  wire epoch = m_tag[`PKD_TAG_EPOCH];
  wire [8:0] spacing = epoch ? cfg_bank1[`PKD_CFG_P] : cfg_bank0[`PKD_CFG_P];

  // Tag without the fields that a beat outside frame lock defines
  reg [`PKD_TAG_W-1:0] unsynced_rest;
  always @* begin
    unsynced_rest                      = m_tag;
    unsynced_rest[`PKD_TAG_LANE_VALID] = 16'd0;
    unsynced_rest[`PKD_TAG_HEAD_LANE]  = 4'd0;
    unsynced_rest[`PKD_TAG_EPOCH]      = 1'b0;
    unsynced_rest[`PKD_TAG_GEN]        = 3'd0;
  end

  // Symbol index of each output beat, counted at m_valid.
  reg [19:0] out_symbol_reg;
  integer lane;
  reg [4:0] lane_count;
  always @* begin
    lane_count = 5'd0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_count = lane_count + {4'd0, lane_valid[lane]};
    end
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      out_symbol_reg <= 20'd0;
    end else if (m_valid) begin
      out_symbol_reg <= out_symbol_reg + {15'd0, lane_count};
    end
  end

  wire [POS_W-1:0] grid_position = grid_lane[POS_W-1:0] - head[POS_W-1:0];
  wire [     19:0] grid_symbol = out_symbol_reg + {{(20 - POS_W) {1'b0}}, grid_position};

  // Last tagged beat and last grid point
  reg              last_sync_reg;
  reg  [      9:0] last_seq_reg;
  reg              last_epoch_reg;
  reg              have_grid_reg;
  reg  [     19:0] last_grid_symbol_reg;
  reg  [      9:0] last_grid_seq_reg;
  reg  [      8:0] last_grid_spacing_reg;

  wire [      9:0] grid_seq = (block_ofs == 8'd0) ? block_seq : block_seq + 10'd1;

  always @(posedge clk) begin
    if (!aresetn) begin
      last_sync_reg <= 1'b0;
      have_grid_reg <= 1'b0;
    end else if (m_valid) begin
      last_sync_reg <= tag_sync;
      if (!tag_sync) begin
        have_grid_reg <= 1'b0;
      end else if (grid) begin
        have_grid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (m_valid) begin
      last_seq_reg   <= block_seq;
      last_epoch_reg <= epoch;
      if (grid) begin
        last_grid_symbol_reg  <= grid_symbol;
        last_grid_seq_reg     <= grid_seq;
        last_grid_spacing_reg <= spacing;
      end
    end
  end

  // Pass bits of the last two rows. A hunt event arrives the cycle after the
  // row that follows the decided one, so the decided row is the older copy.
  reg [8*LANES-1:0] pass_previous_reg;
  reg [8*LANES-1:0] pass_decided_reg;
  always @(posedge clk) begin
    if (pass_valid) begin
      pass_previous_reg <= pass_bits;
      pass_decided_reg  <= pass_previous_reg;
    end
  end

  wire swap = event_hyp[0];
  wire conj = event_hyp[1];
  wire [POS_W-1:0] event_lane = event_symbol[POS_W-1:0];
  wire [LANES-1:0] first_bits = pass_decided_reg[((0+swap)*2+conj)*LANES+:LANES];
  wire [LANES-1:0] second_bits = pass_decided_reg[((2+(1-swap))*2+conj)*LANES+:LANES];

  // ==========================================================================
  // Handshake and lane rule
  // ==========================================================================
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!aresetn) settled |-> (m_valid == $past(
      s_valid, LATENCY
  )));

  a_lane_rule :
  assert property (@(posedge clk) disable iff (!aresetn)
      s_valid |-> (s_head_lane[POS_W-1:0] == next_symbol[POS_W-1:0]));

  // ==========================================================================
  // Tag invariants
  // ==========================================================================
  a_grid_lane_valid :
  assert property (@(posedge clk) disable iff (!aresetn)
      (m_valid && tag_sync && grid) |-> lane_valid[grid_lane]);

  // Fields of a symbol that the beat does not hold are zero
  a_sf_lane_absent :
  assert property (@(posedge clk) disable iff (!aresetn)
      (m_valid && tag_sync && !sf_start) |-> (sf_lane == 4'd0));

  a_grid_fields_absent :
  assert property (@(posedge clk) disable iff (!aresetn)
      (m_valid && tag_sync && !grid) |-> (grid_lane == 4'd0 && grid_sym_x == 2'd0 && grid_sym_y == 2'd0));

  a_unsynced_fields_zero :
  assert property (@(posedge clk) disable iff (!aresetn)
      (m_valid && !tag_sync) |-> (unsynced_rest == {`PKD_TAG_W{1'b0}}));

  a_superframe_on_grid :
  assert property (@(posedge clk) disable iff (!aresetn)
      (m_valid && tag_sync && sf_start) |-> (grid && sf_lane == grid_lane));

  a_sync_starts_at_superframe :
  assert property (@(posedge clk) disable iff (!aresetn)
      (m_valid && tag_sync && !last_sync_reg) |-> sf_start);

  a_block_step :
  assert property (@(posedge clk) disable iff (!aresetn)
      (m_valid && tag_sync && last_sync_reg) |->
      ((block_seq == last_seq_reg) || (block_seq == last_seq_reg + 10'd1)));

  a_block_every_p :
  assert property (@(posedge clk) disable iff (!aresetn)
      (m_valid && tag_sync && grid && have_grid_reg) |->
      ((grid_symbol - last_grid_symbol_reg == {11'd0, last_grid_spacing_reg}) &&
       (grid_seq == last_grid_seq_reg + 10'd1)));

  a_offset_from_grid :
  assert property (@(posedge clk) disable iff (!aresetn)
      (m_valid && tag_sync && have_grid_reg && !(grid && grid_position == {POS_W{1'b0}})) |->
      (out_symbol_reg - last_grid_symbol_reg == {12'd0, block_ofs}));

  a_epoch_at_superframe :
  assert property (@(posedge clk) disable iff (!aresetn)
      (m_valid && tag_sync && last_sync_reg && (epoch != last_epoch_reg)) |-> sf_start);

  a_flip_needs_commit :
  assert property (@(posedge clk) disable iff (!aresetn)
      settled_reg >= 4'd3 && epoch_flip |->
      $past(commit_pending) || $past(commit_pending, 2) || $past(commit_pending, 3));

  // ==========================================================================
  // Lock control
  // ==========================================================================
  a_match_same_symbol :
  assert property (@(posedge clk) disable iff (!aresetn)
      start_confirm |-> (first_bits[event_lane] && second_bits[event_lane]));

  // A low sync_enable leaves hunt with no X/Y offset in the next cycle, and a
  // lock that it ends is a loss of frame
  a_disabled_hunts :
  assert property (@(posedge clk) disable iff (!aresetn)
      !sync_enable |=> (sync_state == 2'd0) && (sync_xy_offset == 4'd0));

  a_disabled_lock_lost :
  assert property (@(posedge clk) disable iff (!aresetn)
      !sync_enable && (sync_state == 2'd2) |=> sync_lof);

  a_lock_from_confirm :
  assert property (@(posedge clk) disable iff (!aresetn)
      $past(aresetn) && sync_state == 2'd2 && $past(sync_state) != 2'd2 |-> $past(sync_state) == 2'd1);

  // The pilot searched for never lies in a row that has already gone past,
  // and the lock start never lies before the beat being tagged.
  wire [19-POS_W:0] pilot_lead = pilot_symbol[19:POS_W] - late_index;
  wire [19:0] arm_lead = arm_symbol - tag_beat_symbol;

  a_pilot_not_passed :
  assert property (@(posedge clk) disable iff (!aresetn) pilot_search |-> !pilot_lead[19-POS_W]);

  a_lock_start_ahead :
  assert property (@(posedge clk) disable iff (!aresetn) (armed && tag_beat_valid) |-> !arm_lead[19]);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind pkd_frame_sync pkd_frame_sync_chk #(
    .LANES(LANES)
) u_frame_sync_chk (
    .clk            (clk),
    .aresetn        (aresetn),
    .s_valid        (s_valid),
    .s_head_lane    (s_head_lane),
    .next_symbol    (next_symbol_reg),
    .m_valid        (m_valid),
    .m_tag          (m_tag),
    .cfg_bank0      (cfg_bank0),
    .cfg_bank1      (cfg_bank1),
    .commit_pending (commit_pending),
    .epoch_flip     (epoch_flip),
    .sync_state     (sync_state),
    .sync_enable    (sync_enable),
    .sync_xy_offset (sync_xy_offset),
    .sync_lof       (sync_lof),
    .pass_valid     (pass_valid),
    .pass_bits      (pass_bits),
    .start_confirm  (u_ctrl.start_confirm),
    .event_hyp      (u_ctrl.event_hyp_reg),
    .event_symbol   (u_ctrl.event_symbol_reg),
    .pilot_search   (u_ctrl.confirming & u_ctrl.tracking_reg & u_ctrl.late_valid_reg),
    .pilot_symbol   (u_ctrl.pilot_symbol_reg),
    .late_index     (u_ctrl.late_index_reg),
    .armed          (u_tag.armed_reg),
    .tag_beat_valid (u_tag.valid_4_reg),
    .tag_beat_symbol(u_tag.symbol_4_reg),
    .arm_symbol     (u_tag.arm_symbol_reg)
);
