// ============================================================================
// pkd_store_pack.v : packs tagged beats into rows
// ============================================================================
`include "pkd_defines.vh"

module pkd_store_pack #(
    parameter LANES = 16
) (
    input wire clk,
    input wire aresetn,

    input wire [`PKD_GEN_W-1:0] lock_gen,
    input wire                  flush,

    // Tagged beats
    input wire                  s_valid,
    input wire [  48*LANES-1:0] s_data,
    input wire [`PKD_TAG_W-1:0] s_tag,

    // Adaptation regressor of one lane of the beat
    input wire [     16*LANES-1:0] s_nco_phase,
    input wire                     s_reg_valid,
    input wire [`PKD_EQ_REG_W-1:0] s_regressor,

    // Rows, {regressor, regressor valid, regressor phase, tag, data}
    output wire                                                    m_valid,
    output wire [48*LANES+`PKD_TAG_W+16+1+`PKD_EQ_REG_W-1:0] m_row
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam LANE_BITS = $clog2(LANES);
  localparam DATA_W = 48 * LANES;
  localparam SYM_W = `PKD_SYM_CPX_W;
  localparam INDEX_W = 6;
  localparam SEQ_W = `PKD_BSEQ_W;
  localparam OFS_W = 8;
  localparam GEN_W = `PKD_GEN_W;
  localparam PHASE_W = `PKD_PHASE_W;
  localparam REG_W = `PKD_EQ_REG_W;
  localparam [LANES-1:0] ALL_LANES = {LANES{1'b1}};
  localparam integer LAST_LANE_VALUE = LANES - 1;
  localparam [LANE_BITS-1:0] LAST_LANE = LAST_LANE_VALUE[LANE_BITS-1:0];

  // ==========================================================================
  // Beat fields
  // ==========================================================================
  // Tag lanes are sized for 16 lanes, and the bits above LANES are zero in
  // the reduced build.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [`PKD_MAX_LANES-1:0] tag_lane_valid = s_tag[`PKD_TAG_LANE_VALID];
  wire    [`PKD_MAX_LANES-1:0] tag_train = s_tag[`PKD_TAG_TRAIN_MASK];
  wire    [   `PKD_LANE_W-1:0] tag_head = s_tag[`PKD_TAG_HEAD_LANE];
  wire    [   `PKD_LANE_W-1:0] tag_sf_lane = s_tag[`PKD_TAG_SF_LANE];
  wire    [   `PKD_LANE_W-1:0] tag_grid_lane = s_tag[`PKD_TAG_GRID_LANE];
  /* verilator lint_on UNUSEDSIGNAL */

  wire    [         LANES-1:0] lane_valid = tag_lane_valid[LANES-1:0];
  wire    [     LANE_BITS-1:0] head = tag_head[LANE_BITS-1:0];
  wire    [     LANE_BITS-1:0] sf_lane = tag_sf_lane[LANE_BITS-1:0];
  wire    [     LANE_BITS-1:0] grid_lane = tag_grid_lane[LANE_BITS-1:0];
  wire    [         LANES-1:0] train = tag_train[LANES-1:0] & lane_valid;
  wire    [       INDEX_W-1:0] train_index = s_tag[`PKD_TAG_TRAIN_INDEX];
  wire    [         SEQ_W-1:0] block_seq = s_tag[`PKD_TAG_BLOCK_SEQ];
  wire    [         OFS_W-1:0] block_ofs = s_tag[`PKD_TAG_BLOCK_OFS];
  wire    [         GEN_W-1:0] beat_gen = s_tag[`PKD_TAG_GEN];
  wire                         take = s_valid && s_tag[`PKD_TAG_SYNC] && (beat_gen == lock_gen);
  wire                         completes = lane_valid[LANES-1];

  // Regressor lane: the grid point, else the last lane
  wire                         beat_grid = s_tag[`PKD_TAG_GRID];
  wire    [     LANE_BITS-1:0] reg_lane = beat_grid ? grid_lane : LAST_LANE;

  // ==========================================================================
  // Split of the beat between the current and the next row
  // ==========================================================================
  reg     [         LANES-1:0] cur_mask;
  reg     [         LANES-1:0] next_mask;
  reg     [     LANE_BITS-1:0] first_train;
  reg     [       INDEX_W-1:0] cur_index;
  reg     [       INDEX_W-1:0] next_index;
  reg     [     LANE_BITS-1:0] lane_offset;
  reg     [       INDEX_W-1:0] lane_index;

  integer                      lane;

  always @* begin
    cur_mask    = lane_valid;
    next_mask   = {LANES{1'b0}};
    first_train = {LANE_BITS{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (completes && (lane[LANE_BITS-1:0] < head)) begin
        cur_mask[lane]  = 1'b0;
        next_mask[lane] = lane_valid[lane];
      end
    end

    // Earliest training lane in symbol order
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (train[lane] && (!train[(lane+LANES-1)%LANES] || (lane[LANE_BITS-1:0] == head))) begin
        first_train = first_train | lane[LANE_BITS-1:0];
      end
    end

    // Index of the lowest training lane of each part
    cur_index  = {INDEX_W{1'b0}};
    next_index = {INDEX_W{1'b0}};
    for (lane = LANES - 1; lane >= 0; lane = lane - 1) begin
      lane_offset = lane[LANE_BITS-1:0] - first_train;
      lane_index  = train_index + {{(INDEX_W - LANE_BITS) {1'b0}}, lane_offset};
      if (train[lane] && cur_mask[lane]) begin
        cur_index = lane_index;
      end
      if (train[lane] && next_mask[lane]) begin
        next_index = lane_index;
      end
    end
  end

  // ==========================================================================
  // Block of the lane 0 symbol
  // ==========================================================================
  wire [LANE_BITS-1:0] lane0_pos = {LANE_BITS{1'b0}} - head;
  wire [LANE_BITS-1:0] grid_pos = grid_lane - head;
  wire                 grid_before_lane0 = s_tag[`PKD_TAG_GRID] && (grid_pos != {LANE_BITS{1'b0}}) &&
                       (grid_pos <= lane0_pos);
  wire [LANE_BITS-1:0] lane0_from_grid = lane0_pos - grid_pos;
  wire [SEQ_W-1:0] lane0_seq = grid_before_lane0 ? block_seq + 1'b1 : block_seq;
  wire [    OFS_W-1:0] lane0_ofs = grid_before_lane0 ?
                         {{(OFS_W - LANE_BITS) {1'b0}}, lane0_from_grid} :
                         block_ofs + {{(OFS_W - LANE_BITS) {1'b0}}, lane0_pos};

  // ==========================================================================
  // Stage A registers
  // ==========================================================================
  reg a_take_reg;
  reg a_refuse_reg;
  reg [DATA_W-1:0] a_data_reg;
  reg [LANES-1:0] a_cur_mask_reg;
  reg [LANES-1:0] a_next_mask_reg;
  reg a_completes_reg;
  reg a_head_zero_reg;
  reg a_sf_cur_reg;
  reg a_sf_next_reg;
  reg [LANE_BITS-1:0] a_sf_lane_reg;
  reg a_grid_cur_reg;
  reg a_grid_next_reg;
  reg [LANE_BITS-1:0] a_grid_lane_reg;
  reg [3:0] a_grid_sym_reg;
  reg [LANES-1:0] a_train_reg;
  reg [INDEX_W-1:0] a_cur_index_reg;
  reg [INDEX_W-1:0] a_next_index_reg;
  reg [SEQ_W-1:0] a_seq_reg;
  reg [OFS_W-1:0] a_ofs_reg;
  reg a_epoch_reg;
  reg [GEN_W-1:0] a_gen_reg;
  reg a_reg_cur_reg;
  reg a_reg_next_reg;
  reg a_reg_grid_reg;
  reg [PHASE_W-1:0] a_reg_phase_reg;
  reg [REG_W-1:0] a_regressor_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      a_take_reg   <= 1'b0;
      a_refuse_reg <= 1'b0;
    end else begin
      a_take_reg   <= take;
      a_refuse_reg <= s_valid && !take;
    end
  end

  always @(posedge clk) begin
    a_data_reg       <= s_data;
    a_cur_mask_reg   <= cur_mask;
    a_next_mask_reg  <= next_mask;
    a_completes_reg  <= completes;
    a_head_zero_reg  <= (head == {LANE_BITS{1'b0}}) && lane_valid[0];
    a_sf_cur_reg     <= s_tag[`PKD_TAG_SF_START] && cur_mask[sf_lane];
    a_sf_next_reg    <= s_tag[`PKD_TAG_SF_START] && next_mask[sf_lane];
    a_sf_lane_reg    <= sf_lane;
    a_grid_cur_reg   <= s_tag[`PKD_TAG_GRID] && cur_mask[grid_lane];
    a_grid_next_reg  <= s_tag[`PKD_TAG_GRID] && next_mask[grid_lane];
    a_grid_lane_reg  <= grid_lane;
    a_grid_sym_reg   <= {s_tag[`PKD_TAG_GRID_SYM_Y], s_tag[`PKD_TAG_GRID_SYM_X]};
    a_train_reg      <= train;
    a_cur_index_reg  <= cur_index;
    a_next_index_reg <= next_index;
    a_seq_reg        <= (head == {LANE_BITS{1'b0}}) ? block_seq : lane0_seq;
    a_ofs_reg        <= (head == {LANE_BITS{1'b0}}) ? block_ofs : lane0_ofs;
    a_epoch_reg      <= s_tag[`PKD_TAG_EPOCH];
    a_gen_reg        <= beat_gen;
    a_reg_cur_reg    <= s_reg_valid && cur_mask[reg_lane];
    a_reg_next_reg   <= s_reg_valid && next_mask[reg_lane];
    a_reg_grid_reg   <= beat_grid;
    a_reg_phase_reg  <= s_nco_phase[reg_lane*PHASE_W+:PHASE_W];
    a_regressor_reg  <= s_regressor;
  end

  // ==========================================================================
  // Row under construction
  // ==========================================================================
  reg  [    DATA_W-1:0] part_data_reg;
  reg  [    DATA_W-1:0] part_data_next;
  reg  [     LANES-1:0] part_fill_reg;
  reg  [     LANES-1:0] part_fill_next;
  reg                   part_sf_reg;
  reg                   part_sf_next;
  reg  [ LANE_BITS-1:0] part_sf_lane_reg;
  reg  [ LANE_BITS-1:0] part_sf_lane_next;
  reg                   part_grid_reg;
  reg                   part_grid_next;
  reg  [ LANE_BITS-1:0] part_grid_lane_reg;
  reg  [ LANE_BITS-1:0] part_grid_lane_next;
  reg  [           3:0] part_grid_sym_reg;
  reg  [           3:0] part_grid_sym_next;
  reg  [     LANES-1:0] part_train_reg;
  reg  [     LANES-1:0] part_train_next;
  reg  [   INDEX_W-1:0] part_index_reg;
  reg  [   INDEX_W-1:0] part_index_next;
  reg  [     SEQ_W-1:0] part_seq_reg;
  reg  [     SEQ_W-1:0] part_seq_next;
  reg  [     OFS_W-1:0] part_ofs_reg;
  reg  [     OFS_W-1:0] part_ofs_next;
  reg                   part_epoch_reg;
  reg                   part_epoch_next;
  reg                   part_reg_valid_reg;
  reg                   part_reg_valid_next;
  reg                   part_reg_grid_reg;
  reg                   part_reg_grid_next;
  reg  [   PHASE_W-1:0] part_reg_phase_reg;
  reg  [   PHASE_W-1:0] part_reg_phase_next;
  reg  [     REG_W-1:0] part_regressor_reg;
  reg  [     REG_W-1:0] part_regressor_next;
  reg                   row_reg_valid_reg;
  reg                   row_reg_valid_next;
  reg  [   PHASE_W-1:0] row_reg_phase_reg;
  reg  [   PHASE_W-1:0] row_reg_phase_next;
  reg  [     REG_W-1:0] row_regressor_reg;
  reg  [     REG_W-1:0] row_regressor_next;

  reg                   row_valid_reg;
  reg                   row_valid_next;
  reg  [    DATA_W-1:0] row_data_reg;
  reg  [    DATA_W-1:0] row_data_next;
  reg  [`PKD_TAG_W-1:0] row_tag_reg;
  reg  [`PKD_TAG_W-1:0] row_tag_next;

  // Merge of the row so far with the current part of the beat
  reg  [    DATA_W-1:0] merge_data;
  reg  [     LANES-1:0] merge_fill;
  reg                   merge_sf;
  reg  [ LANE_BITS-1:0] merge_sf_lane;
  reg                   merge_grid;
  reg  [ LANE_BITS-1:0] merge_grid_lane;
  reg  [           3:0] merge_grid_sym;
  reg  [     LANES-1:0] merge_train;
  reg  [   INDEX_W-1:0] merge_index;
  reg  [     SEQ_W-1:0] merge_seq;
  reg  [     OFS_W-1:0] merge_ofs;
  reg                   merge_epoch;
  reg                   merge_reg_valid;
  reg                   merge_reg_grid;
  reg  [   PHASE_W-1:0] merge_reg_phase;
  reg  [     REG_W-1:0] merge_regressor;
  reg  [    DATA_W-1:0] cur_data_mask;

  wire                  a_usable = a_take_reg && (a_gen_reg == lock_gen) && !flush;
  wire                  a_clear = flush || a_refuse_reg || (a_take_reg && !a_usable);

  always @* begin
    // Lane mask widened to both polarizations
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      cur_data_mask[lane*SYM_W+:SYM_W]         = {SYM_W{a_cur_mask_reg[lane]}};
      cur_data_mask[(LANES+lane)*SYM_W+:SYM_W] = {SYM_W{a_cur_mask_reg[lane]}};
    end

    // A beat at head lane 0 opens a new row
    if (a_head_zero_reg) begin
      merge_data      = a_data_reg;
      merge_fill      = a_cur_mask_reg;
      merge_sf        = a_sf_cur_reg;
      merge_sf_lane   = a_sf_lane_reg;
      merge_grid      = a_grid_cur_reg;
      merge_grid_lane = a_grid_lane_reg;
      merge_grid_sym  = a_grid_sym_reg;
      merge_train     = a_train_reg & a_cur_mask_reg;
      merge_index     = a_cur_index_reg;
      merge_seq       = a_seq_reg;
      merge_ofs       = a_ofs_reg;
      merge_epoch     = a_epoch_reg;
      merge_reg_valid = a_reg_cur_reg;
      merge_reg_grid  = a_reg_grid_reg;
      merge_reg_phase = a_reg_phase_reg;
      merge_regressor = a_regressor_reg;
    end else begin
      merge_data      = (a_data_reg & cur_data_mask) | (part_data_reg & ~cur_data_mask);
      merge_fill      = part_fill_reg | a_cur_mask_reg;
      merge_sf        = part_sf_reg || a_sf_cur_reg;
      merge_sf_lane   = part_sf_reg ? part_sf_lane_reg : a_sf_lane_reg;
      merge_grid      = part_grid_reg || a_grid_cur_reg;
      merge_grid_lane = part_grid_reg ? part_grid_lane_reg : a_grid_lane_reg;
      merge_grid_sym  = part_grid_reg ? part_grid_sym_reg : a_grid_sym_reg;
      merge_train     = part_train_reg | (a_train_reg & a_cur_mask_reg);
      merge_index     = (part_train_reg != {LANES{1'b0}}) ? part_index_reg : a_cur_index_reg;
      merge_seq       = part_seq_reg;
      merge_ofs       = part_ofs_reg;
      merge_epoch     = a_sf_cur_reg ? a_epoch_reg : part_epoch_reg;
      // A grid point's regressor replaces one of the last lane, never the reverse.
      if (a_reg_cur_reg && (a_reg_grid_reg || !part_reg_valid_reg || !part_reg_grid_reg)) begin
        merge_reg_valid = 1'b1;
        merge_reg_grid  = a_reg_grid_reg;
        merge_reg_phase = a_reg_phase_reg;
        merge_regressor = a_regressor_reg;
      end else begin
        merge_reg_valid = part_reg_valid_reg;
        merge_reg_grid  = part_reg_grid_reg;
        merge_reg_phase = part_reg_phase_reg;
        merge_regressor = part_regressor_reg;
      end
    end

    part_data_next = part_data_reg;
    part_fill_next = part_fill_reg;
    part_sf_next = part_sf_reg;
    part_sf_lane_next = part_sf_lane_reg;
    part_grid_next = part_grid_reg;
    part_grid_lane_next = part_grid_lane_reg;
    part_grid_sym_next = part_grid_sym_reg;
    part_train_next = part_train_reg;
    part_index_next = part_index_reg;
    part_seq_next = part_seq_reg;
    part_ofs_next = part_ofs_reg;
    part_epoch_next = part_epoch_reg;
    part_reg_valid_next = part_reg_valid_reg;
    part_reg_grid_next = part_reg_grid_reg;
    part_reg_phase_next = part_reg_phase_reg;
    part_regressor_next = part_regressor_reg;
    row_valid_next = 1'b0;
    row_data_next = merge_data;

    // The regressor counts only when it belongs to the row's regressor symbol.
    row_reg_valid_next = merge_reg_valid && (merge_reg_grid == merge_grid);
    row_reg_phase_next = merge_reg_phase;
    row_regressor_next = merge_regressor;

    // Row tag, with every absent field zero
    row_tag_next = {`PKD_TAG_W{1'b0}};
    row_tag_next[`PKD_TAG_LANE_VALID] = {{(`PKD_MAX_LANES - LANES) {1'b0}}, ALL_LANES};
    row_tag_next[`PKD_TAG_SYNC] = 1'b1;
    row_tag_next[`PKD_TAG_SF_START] = merge_sf;
    row_tag_next[`PKD_TAG_SF_LANE] = merge_sf ? {{(`PKD_LANE_W - LANE_BITS) {1'b0}}, merge_sf_lane} :
        {`PKD_LANE_W{1'b0}};
    row_tag_next[`PKD_TAG_TRAIN_MASK] = {{(`PKD_MAX_LANES - LANES) {1'b0}}, merge_train};
    row_tag_next[`PKD_TAG_TRAIN_INDEX] = (merge_train != {LANES{1'b0}}) ? merge_index :
        {INDEX_W{1'b0}};
    row_tag_next[`PKD_TAG_GRID] = merge_grid;
    row_tag_next[`PKD_TAG_GRID_LANE] = merge_grid ?
        {{(`PKD_LANE_W - LANE_BITS) {1'b0}}, merge_grid_lane} : {`PKD_LANE_W{1'b0}};
    row_tag_next[`PKD_TAG_GRID_SYM_X] = merge_grid ? merge_grid_sym[1:0] : 2'd0;
    row_tag_next[`PKD_TAG_GRID_SYM_Y] = merge_grid ? merge_grid_sym[3:2] : 2'd0;
    row_tag_next[`PKD_TAG_BLOCK_OFS] = merge_ofs;
    row_tag_next[`PKD_TAG_BLOCK_SEQ] = merge_seq;
    row_tag_next[`PKD_TAG_EPOCH] = merge_epoch;
    row_tag_next[`PKD_TAG_GEN] = a_gen_reg;

    if (a_clear) begin
      part_fill_next  = {LANES{1'b0}};
      part_sf_next    = 1'b0;
      part_grid_next  = 1'b0;
      part_train_next = {LANES{1'b0}};
      part_reg_valid_next = 1'b0;
    end else if (a_usable && a_completes_reg) begin
      // Close the row and open the next one with the wrapped lanes
      row_valid_next      = (merge_fill == ALL_LANES);
      part_data_next      = a_data_reg;
      part_fill_next      = a_next_mask_reg;
      part_sf_next        = a_sf_next_reg;
      part_sf_lane_next   = a_sf_lane_reg;
      part_grid_next      = a_grid_next_reg;
      part_grid_lane_next = a_grid_lane_reg;
      part_grid_sym_next  = a_grid_sym_reg;
      part_train_next     = a_train_reg & a_next_mask_reg;
      part_index_next     = a_next_index_reg;
      part_seq_next       = a_seq_reg;
      part_ofs_next       = a_ofs_reg;
      part_epoch_next     = a_epoch_reg;
      part_reg_valid_next = a_reg_next_reg;
      part_reg_grid_next  = a_reg_grid_reg;
      part_reg_phase_next = a_reg_phase_reg;
      part_regressor_next = a_regressor_reg;
    end else if (a_usable) begin
      part_data_next      = merge_data;
      part_fill_next      = merge_fill;
      part_sf_next        = merge_sf;
      part_sf_lane_next   = merge_sf_lane;
      part_grid_next      = merge_grid;
      part_grid_lane_next = merge_grid_lane;
      part_grid_sym_next  = merge_grid_sym;
      part_train_next     = merge_train;
      part_index_next     = merge_index;
      part_seq_next       = merge_seq;
      part_ofs_next       = merge_ofs;
      part_epoch_next     = merge_epoch;
      part_reg_valid_next = merge_reg_valid;
      part_reg_grid_next  = merge_reg_grid;
      part_reg_phase_next = merge_reg_phase;
      part_regressor_next = merge_regressor;
    end
  end

  // ==========================================================================
  // Stage B registers
  // ==========================================================================
  always @(posedge clk) begin
    if (!aresetn) begin
      part_fill_reg  <= {LANES{1'b0}};
      part_sf_reg    <= 1'b0;
      part_grid_reg  <= 1'b0;
      part_train_reg <= {LANES{1'b0}};
      row_valid_reg  <= 1'b0;
      part_reg_valid_reg <= 1'b0;
    end else begin
      part_fill_reg  <= part_fill_next;
      part_sf_reg    <= part_sf_next;
      part_grid_reg  <= part_grid_next;
      part_train_reg <= part_train_next;
      row_valid_reg  <= row_valid_next;
      part_reg_valid_reg <= part_reg_valid_next;
    end
  end

  always @(posedge clk) begin
    part_data_reg      <= part_data_next;
    part_sf_lane_reg   <= part_sf_lane_next;
    part_grid_lane_reg <= part_grid_lane_next;
    part_grid_sym_reg  <= part_grid_sym_next;
    part_index_reg     <= part_index_next;
    part_seq_reg       <= part_seq_next;
    part_ofs_reg       <= part_ofs_next;
    part_epoch_reg     <= part_epoch_next;
    row_data_reg       <= row_data_next;
    row_tag_reg        <= row_tag_next;
    part_reg_grid_reg  <= part_reg_grid_next;
    part_reg_phase_reg <= part_reg_phase_next;
    part_regressor_reg <= part_regressor_next;
    row_reg_valid_reg  <= row_reg_valid_next;
    row_reg_phase_reg  <= row_reg_phase_next;
    row_regressor_reg  <= row_regressor_next;
  end

  assign m_valid = row_valid_reg;
  assign m_row   = {row_regressor_reg, row_reg_valid_reg, row_reg_phase_reg, row_tag_reg, row_data_reg};

endmodule
