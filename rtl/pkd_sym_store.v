// ============================================================================
// pkd_sym_store.v : lookahead row store and record FIFO
// ============================================================================
`include "pkd_defines.vh"

module pkd_sym_store #(
    parameter LANES = 16
) (
    input wire clk,
    input wire aresetn,

    // Derotated beats
    input wire                  s_valid,
    input wire [  48*LANES-1:0] s_data,
    input wire [`PKD_TAG_W-1:0] s_tag,

    // Adaptation regressor of the beat
    input wire [     16*LANES-1:0] s_nco_phase,
    input wire                     s_reg_valid,
    input wire [`PKD_EQ_REG_W-1:0] s_regressor,

    // Kalman records
    input wire                  rec_valid,
    input wire [`PKD_REC_W-1:0] rec_data,
    input wire [`PKD_GEN_W-1:0] lock_gen,

    // Rows with their records
    output wire                  m_valid,
    output wire [  48*LANES-1:0] m_data,
    output wire [`PKD_TAG_W-1:0] m_tag,
    output wire [`PKD_REC_W-1:0] m_rec_head,
    output wire [`PKD_REC_W-1:0] m_rec_next,
    output wire                     m_reg_valid,
    output wire [`PKD_EQ_REG_W-1:0] m_regressor,
    output wire [             15:0] m_reg_phase,

    // Rows lost in the previous cycle
    output wire [1:0] loss_rows
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam DATA_W = 48 * LANES;
  localparam TAG_W = `PKD_TAG_W;
  localparam REC_W = `PKD_REC_W;
  localparam PHASE_W = `PKD_PHASE_W;
  localparam REG_W = `PKD_EQ_REG_W;
  localparam ROW_W = DATA_W + TAG_W + PHASE_W + 1 + REG_W;
  localparam SEQ_W = `PKD_BSEQ_W;
  localparam GEN_W = `PKD_GEN_W;
  localparam ROW_QUEUE = 5;
  localparam REC_QUEUE = 7;
  localparam ROW_DEPTH = `PKD_STORE_BEATS;
  localparam ROW_PTR_W = $clog2(ROW_DEPTH) + 1;
  localparam REC_DEPTH = (LANES >= 16) ? `PKD_STORE_BEATS : `PKD_STORE_BEATS / 2;
  localparam REC_PTR_W = $clog2(REC_DEPTH) + 1;
  localparam [ROW_PTR_W-1:0] ROW_FULL = ROW_DEPTH;
  localparam [ROW_PTR_W-1:0] ROW_UNREAD_LIMIT = ROW_DEPTH - 2;
  localparam integer REC_LIMIT_VALUE = REC_DEPTH - 2;
  localparam LOSS_W = 2;
  localparam [REC_PTR_W-1:0] REC_LIMIT = REC_LIMIT_VALUE[REC_PTR_W-1:0];

  // ==========================================================================
  // Flush on a change of lock generation
  // ==========================================================================
  reg  [GEN_W-1:0] gen_seen_reg;
  wire             flush = (lock_gen != gen_seen_reg);

  always @(posedge clk) begin
    if (!aresetn) begin
      gen_seen_reg <= {GEN_W{1'b0}};
    end else begin
      gen_seen_reg <= lock_gen;
    end
  end

  // ==========================================================================
  // Row packer
  // ==========================================================================
  wire             pack_valid;
  wire [ROW_W-1:0] pack_row;

  pkd_store_pack #(
      .LANES(LANES)
  ) u_pack (
      .clk     (clk),
      .aresetn (aresetn),
      .lock_gen(lock_gen),
      .flush   (flush),
      .s_valid (s_valid),
      .s_data  (s_data),
      .s_tag   (s_tag),
      .s_nco_phase(s_nco_phase),
      .s_reg_valid(s_reg_valid),
      .s_regressor(s_regressor),
      .m_valid (pack_valid),
      .m_row   (pack_row)
  );

  // Only the generation of a packed row is checked here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          TAG_W-1:0] pack_tag = pack_row[DATA_W+:TAG_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [          GEN_W-1:0] pack_gen = pack_tag[`PKD_TAG_GEN];

  // ==========================================================================
  // Row FIFO
  // ==========================================================================
  // The release logic examines the head row and the first three records, and
  // the rest of each queue only buffers the refill from RAM.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROW_QUEUE*ROW_W-1:0] row_queue;
  wire [REC_QUEUE*REC_W-1:0] rec_queue;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                2:0] row_count;
  reg  [                1:0] row_pop;
  wire [      ROW_PTR_W-1:0] row_occupancy;
  wire [      ROW_PTR_W-1:0] row_unread;
  reg                        row_accept;

  pkd_pair_fifo #(
      .WIDTH(ROW_W),
      .DEPTH(ROW_DEPTH),
      .QUEUE(ROW_QUEUE)
  ) u_row_fifo (
      .clk      (clk),
      .aresetn  (aresetn),
      .flush    (flush),
      .s_valid  (row_accept),
      .s_data   (pack_row),
      .m_queue  (row_queue),
      .m_count  (row_count),
      .pop      (row_pop),
      .occupancy(row_occupancy),
      .unread   (row_unread)
  );

  // ==========================================================================
  // Record FIFO
  // ==========================================================================
  wire [          2:0] rec_count;
  reg  [          1:0] rec_pop;
  wire [REC_PTR_W-1:0] rec_occupancy;
  // The record FIFO is bounded by its occupancy, which covers unread entries
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REC_PTR_W-1:0] rec_unread;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 rec_take = rec_valid && (rec_data[`PKD_REC_GEN] == lock_gen);
  wire                 rec_accept = rec_take && (rec_occupancy <= REC_LIMIT);

  pkd_pair_fifo #(
      .WIDTH(REC_W),
      .DEPTH(REC_DEPTH),
      .QUEUE(REC_QUEUE)
  ) u_rec_fifo (
      .clk      (clk),
      .aresetn  (aresetn),
      .flush    (flush),
      .s_valid  (rec_accept),
      .s_data   (rec_data),
      .m_queue  (rec_queue),
      .m_count  (rec_count),
      .pop      (rec_pop),
      .occupancy(rec_occupancy),
      .unread   (rec_unread)
  );

  // ==========================================================================
  // Release
  // ==========================================================================
  wire [ROW_W-1:0] head_row = row_queue[ROW_W-1:0];
  wire [TAG_W-1:0] head_tag = head_row[DATA_W+:TAG_W];
  wire [SEQ_W-1:0] head_seq = head_tag[`PKD_TAG_BLOCK_SEQ];
  wire [SEQ_W-1:0] head_seq_next = head_seq + 1'b1;
  wire head_two = head_tag[`PKD_TAG_GRID] && (head_tag[`PKD_TAG_GRID_LANE] != {`PKD_LANE_W{1'b0}});
  wire head_valid = (row_count != 3'd0);

  wire [REC_W-1:0] record0 = rec_queue[0*REC_W+:REC_W];
  wire [REC_W-1:0] record1 = rec_queue[1*REC_W+:REC_W];
  wire [REC_W-1:0] record2 = rec_queue[2*REC_W+:REC_W];
  wire [SEQ_W-1:0] record0_ahead = record0[`PKD_REC_BLOCK_SEQ] - head_seq;

  wire skip = head_valid && (rec_count != 3'd0) && record0_ahead[SEQ_W-1];
  wire [REC_W-1:0] cand0 = skip ? record1 : record0;
  wire [REC_W-1:0] cand1 = skip ? record2 : record1;
  wire cand0_valid = skip ? (rec_count >= 3'd2) : (rec_count >= 3'd1);
  wire cand1_valid = skip ? (rec_count >= 3'd3) : (rec_count >= 3'd2);
  wire [SEQ_W-1:0] cand0_ahead = cand0[`PKD_REC_BLOCK_SEQ] - head_seq;
  wire cand0_match = cand0_valid && (cand0_ahead == {SEQ_W{1'b0}});
  wire cand0_newer = cand0_valid && (cand0_ahead != {SEQ_W{1'b0}}) && !cand0_ahead[SEQ_W-1];
  wire cand1_match = cand1_valid && (cand1[`PKD_REC_BLOCK_SEQ] == head_seq_next);
  wire cand1_other = cand1_valid && (cand1[`PKD_REC_BLOCK_SEQ] != head_seq_next);

  wire leave = head_valid && cand0_match && (!head_two || cand1_match);
  wire drop_order = head_valid && (cand0_newer || (head_two && cand0_match && cand1_other));
  wire store_full = (row_occupancy >= ROW_FULL);
  wire drop_full = pack_valid && store_full && head_valid && !leave && !drop_order;

  always @* begin
    row_accept = pack_valid && (pack_gen == lock_gen) && !flush &&
        (!store_full || leave || drop_order || drop_full) && (row_unread <= ROW_UNREAD_LIMIT);
    row_pop = {1'b0, leave || drop_order || drop_full};
    rec_pop = {1'b0, skip} + {1'b0, leave && head_two};
  end

  // ==========================================================================
  // Row losses
  // ==========================================================================
  // Drops before the first release of a generation remove the rows ahead of
  // its first record, which never get one, so only later drops are losses.
  reg               released_reg;
  reg  [LOSS_W-1:0] loss_rows_reg;
  wire              row_refused = pack_valid && (pack_gen == lock_gen) && !flush && !row_accept;
  wire              row_dropped = (drop_order || drop_full) && released_reg && !flush;

  always @(posedge clk) begin
    if (!aresetn) begin
      released_reg  <= 1'b0;
      loss_rows_reg <= {LOSS_W{1'b0}};
    end else begin
      released_reg  <= (released_reg || leave) && !flush;
      loss_rows_reg <= {1'b0, row_refused} + {1'b0, row_dropped};
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================
  reg              out_valid_reg;
  reg [DATA_W-1:0] out_data_reg;
  reg [ TAG_W-1:0] out_tag_reg;
  reg [ REC_W-1:0] out_head_reg;
  reg [ REC_W-1:0] out_next_reg;
  reg              out_reg_valid_reg;
  reg [PHASE_W-1:0] out_reg_phase_reg;
  reg [  REG_W-1:0] out_regressor_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= leave && !flush;
    end
  end

  always @(posedge clk) begin
    if (leave) begin
      out_data_reg <= head_row[DATA_W-1:0];
      out_tag_reg  <= head_tag;
      out_head_reg <= cand0;
      out_next_reg <= head_two ? cand1 : cand0;
      out_reg_phase_reg <= head_row[DATA_W+TAG_W+:PHASE_W];
      out_reg_valid_reg <= head_row[DATA_W+TAG_W+PHASE_W];
      out_regressor_reg <= head_row[ROW_W-1-:REG_W];
    end
  end

  assign m_valid    = out_valid_reg;
  assign m_data     = out_data_reg;
  assign m_tag      = out_tag_reg;
  assign m_rec_head = out_head_reg;
  assign m_rec_next = out_next_reg;
  assign loss_rows  = loss_rows_reg;
  assign m_reg_valid = out_reg_valid_reg;
  assign m_regressor = out_regressor_reg;
  assign m_reg_phase = out_reg_phase_reg;

endmodule
