// ============================================================================
// pkd_em_chk.sv : row, record and latency assertions for pkd_em
// ============================================================================
`include "pkd_defines.vh"

module pkd_em_chk #(
    parameter LANES = 16
) (
    input logic                  clk,
    input logic                  aresetn,
    input logic                  s_valid,
    input logic [  48*LANES-1:0] s_data,
    input logic [`PKD_TAG_W-1:0] s_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [`PKD_REC_W-1:0] s_rec_head,
    input logic [`PKD_REC_W-1:0] s_rec_next,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [`PKD_CFG_W-1:0] cfg_bank0,
    input logic [`PKD_CFG_W-1:0] cfg_bank1,
    input logic                  m_valid,
    input logic [  48*LANES-1:0] m_data,
    input logic [`PKD_TAG_W-1:0] m_tag,
    input logic [          23:0] m_llr_scale
);

  localparam LATENCY = 58;
  localparam DEPTH = 64;
  localparam PTR_W = 6;
  localparam ROW_W = `PKD_TAG_W + 48 * LANES + 24;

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
  // Row under test
  // ==========================================================================
  // The block of lane 0 follows the settings of lane 0's epoch, which at a
  // superframe start is that of the previous row.
  logic seen_row;
  logic [`PKD_GEN_W-1:0] last_gen;
  logic last_epoch;

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      seen_row   <= 1'b0;
      last_gen   <= '0;
      last_epoch <= 1'b0;
    end else if (s_valid) begin
      seen_row   <= 1'b1;
      last_gen   <= s_tag[`PKD_TAG_GEN];
      last_epoch <= s_tag[`PKD_TAG_EPOCH];
    end
  end

  logic has_previous;
  logic sf_inside;
  logic head_known;
  logic head_epoch;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [`PKD_CFG_W-1:0] cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [8:0] pilot_spacing;
  logic [15:0] train_mask;
  logic split;
  logic [8:0] last_position;
  logic [8:0] split_position;
  logic [`PKD_BSEQ_W-1:0] next_seq;

  assign has_previous = seen_row && (s_tag[`PKD_TAG_GEN] == last_gen);
  assign sf_inside = s_tag[`PKD_TAG_SF_START] && (s_tag[`PKD_TAG_SF_LANE] != 4'd0);
  // Without a previous row the epoch of lane 0 is not known at a flip.
  assign head_known = !sf_inside || has_previous;
  assign head_epoch = sf_inside && has_previous ? last_epoch : s_tag[`PKD_TAG_EPOCH];
  assign cfg = head_epoch ? cfg_bank1 : cfg_bank0;
  assign pilot_spacing = cfg[`PKD_CFG_P];
  assign train_mask = s_tag[`PKD_TAG_TRAIN_MASK];
  assign split = s_tag[`PKD_TAG_GRID] && (s_tag[`PKD_TAG_GRID_LANE] != 4'd0);
  assign last_position = {1'b0, s_tag[`PKD_TAG_BLOCK_OFS]} + 9'(LANES - 1);
  assign split_position = {1'b0, s_tag[`PKD_TAG_BLOCK_OFS]} + {5'd0, s_tag[`PKD_TAG_GRID_LANE]};
  assign next_seq = s_tag[`PKD_TAG_BLOCK_SEQ] + 1'b1;

  // ==========================================================================
  // Rows from the store
  // ==========================================================================
  row_is_full :
  assert property (disable iff (!aresetn || !reset_seen)
    s_valid |-> (s_tag[`PKD_TAG_LANE_VALID] == {{(16 - LANES){1'b0}}, {LANES{1'b1}}})
             && (s_tag[`PKD_TAG_HEAD_LANE] == 4'd0) && s_tag[`PKD_TAG_SYNC]);

  offset_inside_block :
  assert property (disable iff (!aresetn || !reset_seen)
    s_valid && head_known |-> ({1'b0, s_tag[`PKD_TAG_BLOCK_OFS]} < pilot_spacing));

  grid_lane_in_row :
  assert property (disable iff (!aresetn || !reset_seen)
    s_valid && s_tag[`PKD_TAG_GRID] |-> (32'(s_tag[`PKD_TAG_GRID_LANE]) < LANES));

  // The record constants assume that the epoch boundary is the block boundary.
  superframe_start_on_grid :
  assert property (disable iff (!aresetn || !reset_seen)
    s_valid && s_tag[`PKD_TAG_SF_START]
    |-> s_tag[`PKD_TAG_GRID] && (s_tag[`PKD_TAG_GRID_LANE] == s_tag[`PKD_TAG_SF_LANE]));

  head_block_holds_row :
  assert property (disable iff (!aresetn || !reset_seen)
    s_valid && head_known && !split |-> (last_position < pilot_spacing));

  split_ends_head_block :
  assert property (disable iff (!aresetn || !reset_seen)
    s_valid && head_known && split |-> (split_position == pilot_spacing));

  training_lanes_contiguous :
  assert property (disable iff (!aresetn || !reset_seen)
    s_valid |-> ((train_mask + (train_mask & (~train_mask + 16'd1))) & train_mask) == 16'd0);

  // ==========================================================================
  // Record pairing
  // ==========================================================================
  head_record_matches :
  assert property (disable iff (!aresetn || !reset_seen)
    s_valid |-> (s_rec_head[`PKD_REC_BLOCK_SEQ] == s_tag[`PKD_TAG_BLOCK_SEQ])
             && (s_rec_head[`PKD_REC_GEN] == s_tag[`PKD_TAG_GEN]));

  next_record_matches :
  assert property (disable iff (!aresetn || !reset_seen)
    s_valid && split
    |-> (s_rec_next[`PKD_REC_BLOCK_SEQ] == next_seq)
     && (s_rec_next[`PKD_REC_GEN] == s_tag[`PKD_TAG_GEN]));

  // ==========================================================================
  // Fixed latency and pass-through
  // ==========================================================================
  logic [LATENCY-1:0] valid_pipe;
  logic [ROW_W-1:0] rows_in[0:DEPTH-1];
  // The low four bits of the record's scale are below the output's step.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [`PKD_REC_LLR_W-1:0] head_llr_scale;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_llr_scale = s_rec_head[`PKD_REC_LLR_SCALE];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      valid_pipe <= '0;
      write_ptr  <= '0;
      read_ptr   <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], s_valid};
      if (s_valid) begin
        rows_in[write_ptr] <= {s_tag, s_data, head_llr_scale[`PKD_REC_LLR_W-1:4]};
        write_ptr <= write_ptr + 1'b1;
      end
      if (m_valid) begin
        read_ptr <= read_ptr + 1'b1;
      end
    end
  end

  valid_after_fixed_latency :
  assert property (disable iff (!aresetn || !reset_seen) m_valid == valid_pipe[LATENCY-1]);

  row_passes_unchanged :
  assert property (disable iff (!aresetn || !reset_seen)
    m_valid |-> ({m_tag, m_data, m_llr_scale} == rows_in[read_ptr]));

endmodule

bind pkd_em pkd_em_chk #(
    .LANES(LANES)
) u_pkd_em_chk (
    .clk        (clk),
    .aresetn    (aresetn),
    .s_valid    (s_valid),
    .s_data     (s_data),
    .s_tag      (s_tag),
    .s_rec_head (s_rec_head),
    .s_rec_next (s_rec_next),
    .cfg_bank0  (cfg_bank0),
    .cfg_bank1  (cfg_bank1),
    .m_valid    (m_valid),
    .m_data     (m_data),
    .m_tag      (m_tag),
    .m_llr_scale(m_llr_scale)
);

