// ============================================================================
// pkd_sym_store_chk.sv : row accounting, pairing and order assertions
// ============================================================================
`include "pkd_defines.vh"

module pkd_sym_store_chk #(
    parameter LANES = 16
) (
    input wire                  clk,
    input wire                  aresetn,
    input wire [`PKD_GEN_W-1:0] lock_gen,
    input wire                  flush,

    // Row path
    input wire                              pack_valid,
    input wire [                       2:0] pack_gen,
    input wire                              row_accept,
    input wire [                       1:0] row_pop,
    input wire [                       2:0] row_count,
    input wire [$clog2(`PKD_STORE_BEATS):0] row_occupancy,
    input wire [$clog2(`PKD_STORE_BEATS):0] row_unread,
    input wire                              leave,
    input wire                              drop_order,
    input wire                              drop_full,

    // Record path
    input wire                  rec_take,
    input wire                  rec_accept,
    input wire [           1:0] rec_pop,
    input wire [           2:0] rec_count,
    // Only the block number and generation fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`PKD_REC_W-1:0] record0,
    /* verilator lint_on UNUSEDSIGNAL */

    // Output
    input wire                  m_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`PKD_TAG_W-1:0] m_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`PKD_REC_W-1:0] m_rec_head,
    input wire [`PKD_REC_W-1:0] m_rec_next,
    input wire [           1:0] loss_rows
);

  localparam ROW_DEPTH = `PKD_STORE_BEATS;
  localparam SEQ_W = `PKD_BSEQ_W;
  localparam [15:0] FULL_MASK = (1 << LANES) - 1;

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Row accounting
  // ==========================================================================
  // Rows accepted equal rows that left, rows dropped, rows flushed and rows
  // still held.
  reg [31:0] rows_in_reg;
  reg [31:0] rows_left_reg;
  reg [31:0] rows_dropped_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      rows_in_reg      <= 32'd0;
      rows_left_reg    <= 32'd0;
      rows_dropped_reg <= 32'd0;
    end else if (flush) begin
      rows_in_reg      <= 32'd0;
      rows_left_reg    <= 32'd0;
      rows_dropped_reg <= 32'd0;
    end else begin
      rows_in_reg      <= rows_in_reg + {31'd0, row_accept};
      rows_left_reg    <= rows_left_reg + {31'd0, leave};
      rows_dropped_reg <= rows_dropped_reg + {31'd0, drop_order || drop_full};
    end
  end

  rows_conserved :
  assert property (disable iff (!aresetn)
      32'(row_occupancy) == rows_in_reg - rows_left_reg - rows_dropped_reg);

  row_actions_exclusive :
  assert property (disable iff (!aresetn) $onehot0({leave, drop_order, drop_full}));

  row_pop_within_queue :
  assert property (disable iff (!aresetn) {1'b0, row_pop} <= row_count);

  rec_pop_within_queue :
  assert property (disable iff (!aresetn) {1'b0, rec_pop} <= rec_count);

  // ==========================================================================
  // Losses
  // ==========================================================================
  // A generation has released a row once a row left after its flush
  reg        released_reg;
  reg  [1:0] losses_reg;
  wire       refused = pack_valid && (pack_gen == lock_gen) && !flush && !row_accept;
  wire       dropped = (drop_order || drop_full) && released_reg && !flush;

  always @(posedge clk) begin
    if (!aresetn) begin
      released_reg <= 1'b0;
      losses_reg   <= 2'd0;
    end else begin
      released_reg <= (released_reg || leave) && !flush;
      losses_reg   <= {1'b0, refused} + {1'b0, dropped};
    end
  end

  losses_reported :
  assert property (disable iff (!aresetn) loss_rows == losses_reg);

  // The fault injection bench defines PKD_STORE_LOSS_INJECT to provoke losses
`ifndef PKD_STORE_LOSS_INJECT
  current_row_accepted :
  assert property (disable iff (!aresetn) !refused);

  no_drop_after_release :
  assert property (disable iff (!aresetn) !dropped);
`endif

  // ==========================================================================
  // No overflow
  // ==========================================================================
  row_store_bounded :
  assert property (disable iff (!aresetn) row_occupancy <= ROW_DEPTH);

  row_write_safe :
  assert property (disable iff (!aresetn) row_accept |-> row_unread <= ROW_DEPTH - 2);

  record_never_refused :
  assert property (disable iff (!aresetn) rec_take && !flush |-> rec_accept);

  // ==========================================================================
  // Pairing and generation
  // ==========================================================================
  queued_record_current :
  assert property (disable iff (!aresetn)
      (rec_count != 3'd0) && !flush |-> (record0[`PKD_REC_GEN] == lock_gen));

  head_record_paired :
  assert property (disable iff (!aresetn)
      m_valid |-> (m_rec_head[`PKD_REC_BLOCK_SEQ] == m_tag[`PKD_TAG_BLOCK_SEQ]) &&
      (m_rec_head[`PKD_REC_GEN] == m_tag[`PKD_TAG_GEN]));

  next_record_paired :
  assert property (disable iff (!aresetn)
      m_valid && m_tag[`PKD_TAG_GRID] && (m_tag[`PKD_TAG_GRID_LANE] != 4'd0) |->
      (m_rec_next[`PKD_REC_BLOCK_SEQ] == m_tag[`PKD_TAG_BLOCK_SEQ] + 1'b1) &&
      (m_rec_next[`PKD_REC_GEN] == m_tag[`PKD_TAG_GEN]));

  single_block_record :
  assert property (disable iff (!aresetn)
      m_valid && !(m_tag[`PKD_TAG_GRID] && (m_tag[`PKD_TAG_GRID_LANE] != 4'd0)) |->
      (m_rec_next == m_rec_head));

  row_of_current_generation :
  assert property (disable iff (!aresetn)
      $past(aresetn) && m_valid |-> (m_tag[`PKD_TAG_GEN] == $past(lock_gen)));

  // ==========================================================================
  // Lane rule and order
  // ==========================================================================
  row_is_full :
  assert property (disable iff (!aresetn)
      m_valid |-> (m_tag[`PKD_TAG_LANE_VALID] == FULL_MASK) && (m_tag[`PKD_TAG_HEAD_LANE] == 4'd0)
      && m_tag[`PKD_TAG_SYNC]);

  // Block numbers of successive rows of one generation never go back
  reg              seen_reg;
  reg  [SEQ_W-1:0] last_seq_reg;
  reg  [      2:0] last_gen_reg;
  wire [SEQ_W-1:0] seq_step = m_tag[`PKD_TAG_BLOCK_SEQ] - last_seq_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      seen_reg <= 1'b0;
    end else if (m_valid) begin
      seen_reg     <= 1'b1;
      last_seq_reg <= m_tag[`PKD_TAG_BLOCK_SEQ];
      last_gen_reg <= m_tag[`PKD_TAG_GEN];
    end
  end

  rows_in_order :
  assert property (disable iff (!aresetn)
      m_valid && seen_reg && (m_tag[`PKD_TAG_GEN] == last_gen_reg) |-> !seq_step[SEQ_W-1]);

endmodule

bind pkd_sym_store pkd_sym_store_chk #(
    .LANES(LANES)
) u_pkd_sym_store_chk (
    .clk          (clk),
    .aresetn      (aresetn),
    .lock_gen     (lock_gen),
    .flush        (flush),
    .pack_valid   (pack_valid),
    .pack_gen     (pack_gen),
    .row_accept   (row_accept),
    .row_pop      (row_pop),
    .row_count    (row_count),
    .row_occupancy(row_occupancy),
    .row_unread   (row_unread),
    .leave        (leave),
    .drop_order   (drop_order),
    .drop_full    (drop_full),
    .rec_take     (rec_take),
    .rec_accept   (rec_accept),
    .rec_pop      (rec_pop),
    .rec_count    (rec_count),
    .record0      (record0),
    .m_valid      (m_valid),
    .m_tag        (m_tag),
    .m_rec_head   (m_rec_head),
    .m_rec_next   (m_rec_next),
    .loss_rows    (loss_rows)
);
