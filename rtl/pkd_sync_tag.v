// ============================================================================
// pkd_sync_tag.v : frame tag tracker, epoch and output fix
// ============================================================================
`include "pkd_defines.vh"

module pkd_sync_tag #(
    parameter LANES = 16,
    parameter SYM_COUNT_W = 20,
    parameter [2*`PKD_TRAIN_LEN-1:0] CODES_X = {2 * `PKD_TRAIN_LEN{1'b0}},
    parameter [2*`PKD_TRAIN_LEN-1:0] CODES_Y = {2 * `PKD_TRAIN_LEN{1'b0}}
) (
    input  wire                                      clk,
    input  wire                                      aresetn,
    input  wire                                      beat_valid,
    input  wire [                         LANES-1:0] beat_lane_valid,
    input  wire [                 $clog2(LANES)-1:0] beat_head,
    input  wire [                   $clog2(LANES):0] beat_count,
    input  wire [                   SYM_COUNT_W-1:0] beat_symbol,
    input  wire [`PKD_POLS*LANES*`PKD_SYM_CPX_W-1:0] beat_data,
    input  wire [                    `PKD_CFG_W-1:0] cfg_bank0,
    input  wire [                    `PKD_CFG_W-1:0] cfg_bank1,
    input  wire                                      commit_pending,
    input  wire [                               1:0] sync_state,
    input  wire [                               1:0] sync_hypothesis,
    input  wire [                    `PKD_GEN_W-1:0] lock_gen,
    input  wire                                      arm_valid,
    input  wire [                   SYM_COUNT_W-1:0] arm_symbol,
    output wire                                      m_valid,
    output wire [`PKD_POLS*LANES*`PKD_SYM_CPX_W-1:0] m_data,
    output wire [                    `PKD_TAG_W-1:0] m_tag,
    output wire                                      epoch_flip,
    output wire                                      expect_valid,
    output wire [                   SYM_COUNT_W-1:0] expect_symbol,
    output wire                                      flip_unlocked,
    output wire [                   SYM_COUNT_W-1:0] flip_symbol,
    output wire [                               8:0] pilot_spacing,
    output wire [                   SYM_COUNT_W-1:0] first_pilot_offset,
    output wire [                   SYM_COUNT_W-1:0] cutoff_offset,
    output wire [                   SYM_COUNT_W-1:0] lock_offset
);

  // ==========================================================================
  // Widths, states and constants
  // ==========================================================================
  localparam POS_W = $clog2(LANES);
  localparam COUNT_W = POS_W + 1;
  localparam SYM_W = `PKD_SYM_W;
  localparam CPX_W = `PKD_SYM_CPX_W;
  localparam BEAT_W = `PKD_POLS * LANES * CPX_W;
  localparam LANE_W = `PKD_LANE_W;
  localparam P_W = 9;
  localparam OFS_W = 10;
  localparam M_W = 12;
  localparam BSEQ_W = `PKD_BSEQ_W;
  localparam TPOS_W = 7;
  localparam LFSR_W = `PKD_PILOT_LFSR_W;
  localparam PENDING_W = 14;
  localparam LENGTH_W = P_W + M_W;

  localparam [1:0] STATE_LOCK = 2'd2;
  localparam [TPOS_W-1:0] TRAIN_END = `PKD_TRAIN_LEN;
  localparam [PENDING_W-1:0] FLIP_SYMBOLS = `PKD_FLIP_SYMBOLS;
  localparam [BSEQ_W-1:0] BLOCK_BEFORE = {BSEQ_W{1'b1}};
  localparam [SYM_COUNT_W-1:0] PEAK_DISTANCE = `PKD_TRAIN_LEN - 1;
  localparam [SYM_COUNT_W-1:0] CUTOFF_DISTANCE = 256 + `PKD_TRAIN_LEN - 1;
  localparam signed [SYM_W-1:0] SYM_MAX = {1'b0, {(SYM_W - 1) {1'b1}}};
  localparam signed [SYM_W-1:0] SYM_MIN = {1'b1, {(SYM_W - 1) {1'b0}}};

  // Only the tap bits of the next two steps form the code.
  /* verilator lint_off UNUSEDSIGNAL */
  function [1:0] pilot_code;
    input [LFSR_W-1:0] state;
    begin
      pilot_code = {state[7] ^ state[3], state[8] ^ state[4]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [LFSR_W-1:0] pilot_advance;
    input [LFSR_W-1:0] state;
    begin
      pilot_advance = {state[6:0], state[8] ^ state[4], state[7] ^ state[3]};
    end
  endfunction

  function [TPOS_W-1:0] training_add;
    input [TPOS_W-1:0] position;
    input [COUNT_W-1:0] count;
    reg [TPOS_W:0] sum;
    begin
      sum = {1'b0, position} + {{(TPOS_W + 1 - COUNT_W) {1'b0}}, count};
      training_add = (sum >= {1'b0, TRAIN_END}) ? TRAIN_END : sum[TPOS_W-1:0];
    end
  endfunction

  genvar lane;
  genvar pol;

  // ==========================================================================
  // Stages 2 to 4: output fix and delay
  // ==========================================================================
  // The tag waits here so that the lock control, which runs behind the beat
  // stream, can hand over the lock start before its beat is tagged.
  wire [BEAT_W-1:0] fixed_data;
  wire swap = sync_hypothesis[0];
  wire conjugate = sync_hypothesis[1];

  generate
    for (pol = 0; pol < `PKD_POLS; pol = pol + 1) begin : g_fix_pol
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_fix_lane
        localparam integer OFFSET = (pol * LANES + lane) * CPX_W;
        localparam integer SWAPPED = ((1 - pol) * LANES + lane) * CPX_W;
        wire [CPX_W-1:0] source = swap ? beat_data[SWAPPED+:CPX_W] : beat_data[OFFSET+:CPX_W];
        wire signed [SYM_W-1:0] source_im = source[SYM_W+:SYM_W];
        wire signed [SYM_W-1:0] negated_im = (source_im == SYM_MIN) ? SYM_MAX : -source_im;
        assign fixed_data[OFFSET+:CPX_W] = {conjugate ? negated_im : source_im, source[0+:SYM_W]};
      end
    end
  endgenerate

  reg                   valid_2_reg;
  reg                   valid_3_reg;
  reg                   valid_4_reg;
  reg [      LANES-1:0] lanes_2_reg;
  reg [      LANES-1:0] lanes_3_reg;
  reg [      LANES-1:0] lanes_4_reg;
  reg [      POS_W-1:0] head_2_reg;
  reg [      POS_W-1:0] head_3_reg;
  reg [      POS_W-1:0] head_4_reg;
  reg [    COUNT_W-1:0] count_2_reg;
  reg [    COUNT_W-1:0] count_3_reg;
  reg [    COUNT_W-1:0] count_4_reg;
  reg [SYM_COUNT_W-1:0] symbol_2_reg;
  reg [SYM_COUNT_W-1:0] symbol_3_reg;
  reg [SYM_COUNT_W-1:0] symbol_4_reg;
  reg [     BEAT_W-1:0] data_2_reg;
  reg [     BEAT_W-1:0] data_3_reg;
  reg [     BEAT_W-1:0] data_4_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      valid_2_reg <= 1'b0;
      valid_3_reg <= 1'b0;
      valid_4_reg <= 1'b0;
    end else begin
      valid_2_reg <= beat_valid;
      valid_3_reg <= valid_2_reg;
      valid_4_reg <= valid_3_reg;
    end
  end

  always @(posedge clk) begin
    lanes_2_reg  <= beat_lane_valid;
    lanes_3_reg  <= lanes_2_reg;
    lanes_4_reg  <= lanes_3_reg;
    head_2_reg   <= beat_head;
    head_3_reg   <= head_2_reg;
    head_4_reg   <= head_3_reg;
    count_2_reg  <= beat_count;
    count_3_reg  <= count_2_reg;
    count_4_reg  <= count_3_reg;
    symbol_2_reg <= beat_symbol;
    symbol_3_reg <= symbol_2_reg;
    symbol_4_reg <= symbol_3_reg;
    data_2_reg   <= fixed_data;
    data_3_reg   <= data_2_reg;
    data_4_reg   <= data_3_reg;
  end

  // ==========================================================================
  // Settings of the current and the next epoch
  // ==========================================================================
  // The values are formed from both banks a cycle early and picked by the
  // registered epoch_next, so the flip decision reaches only a multiplexer
  // and not the product and sums behind it. Each pick has its own kept copy
  // of the select.
  localparam BANKS = 2;
  localparam INDEX_W = 6;
  localparam TRAIN_STARTS = 4;

  reg epoch_reg;
  wire epoch_next;

  (* keep *) reg select_spacing_reg;
  (* keep *) reg select_block_reg;
  (* keep *) reg select_train_reg;
  (* keep *) reg select_length_reg;

  always @(posedge clk) begin
    select_spacing_reg <= epoch_next;
    select_block_reg   <= epoch_next;
    select_train_reg   <= epoch_next;
    select_length_reg  <= epoch_next;
  end

  reg [P_W-1:0] spacing_bank_reg[0:BANKS-1];
  reg [M_W-1:0] last_block_bank_reg[0:BANKS-1];
  reg [2:0] train_blocks_bank_reg[0:BANKS-1];
  reg [TRAIN_STARTS*INDEX_W-1:0] train_index_bank_reg[0:BANKS-1];
  reg [15:0] length_bank_reg[0:BANKS-1];

  genvar bank;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      // Frame sync reads only P and M from the banks.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`PKD_CFG_W-1:0] settings = (bank == 0) ? cfg_bank0 : cfg_bank1;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [P_W-1:0] spacing_next = settings[`PKD_CFG_P];
      wire [M_W-1:0] blocks_next = settings[`PKD_CFG_M];

      // Blocks whose start lies in the training: ceil(64 / P).
      wire [2:0] train_blocks_next = (spacing_next >= 9'd64) ? 3'd1 :
                                     (spacing_next >= 9'd32) ? 3'd2 :
                                     (spacing_next >= 9'd22) ? 3'd3 : 3'd4;
      // L is at most 32,768 in every accepted set, so 16 bits hold it.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [LENGTH_W-1:0] length_product = spacing_next * blocks_next;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [5:0] spacing_twice = {spacing_next[4:0], 1'b0};
      wire [5:0] spacing_thrice = {spacing_next[4:0], 1'b0} + spacing_next[5:0];

      always @(posedge clk) begin
        spacing_bank_reg[bank]      <= spacing_next;
        last_block_bank_reg[bank]   <= blocks_next - 1'b1;
        train_blocks_bank_reg[bank] <= train_blocks_next;
        train_index_bank_reg[bank]  <= {spacing_thrice, spacing_twice, spacing_next[5:0], {INDEX_W{1'b0}}};
        length_bank_reg[bank]       <= length_product[15:0];
      end
    end
  endgenerate

  wire [P_W-1:0] spacing_current = spacing_bank_reg[select_spacing_reg];
  wire [P_W-1:0] spacing_other = spacing_bank_reg[~select_spacing_reg];
  wire [M_W-1:0] last_block_current = last_block_bank_reg[select_block_reg];
  wire [2:0] train_blocks = train_blocks_bank_reg[select_train_reg];
  wire [TRAIN_STARTS*INDEX_W-1:0] train_index = train_index_bank_reg[select_train_reg];
  wire [15:0] length_current = length_bank_reg[select_length_reg];

  reg [SYM_COUNT_W-1:0] first_pilot_reg;
  reg [SYM_COUNT_W-1:0] cutoff_reg;
  reg [SYM_COUNT_W-1:0] lock_reg;

  // Offsets from a hunt peak to its first pilot, the confirmation cutoff and
  // the lock start.
  wire [P_W+1:0] first_pilot_span = (train_blocks == 3'd1) ? {2'b00, spacing_current} :
                                    (train_blocks == 3'd2) ? {1'b0, spacing_current, 1'b0} :
                                    (train_blocks == 3'd3) ? {1'b0, spacing_current, 1'b0} + {2'b00, spacing_current} :
                                    {spacing_current, 2'b00};
  wire [SYM_COUNT_W-1:0] length_wide = {{(SYM_COUNT_W - 16) {1'b0}}, length_current};

  always @(posedge clk) begin
    first_pilot_reg <= {{(SYM_COUNT_W - P_W - 2) {1'b0}}, first_pilot_span} - PEAK_DISTANCE;
    cutoff_reg      <= length_wide - CUTOFF_DISTANCE;
    lock_reg        <= length_wide - PEAK_DISTANCE;
  end

  assign pilot_spacing      = spacing_current;
  assign first_pilot_offset = first_pilot_reg;
  assign cutoff_offset      = cutoff_reg;
  assign lock_offset        = lock_reg;

  // ==========================================================================
  // Frame tracker
  // ==========================================================================
  reg sync_reg;
  reg armed_reg;
  reg [SYM_COUNT_W-1:0] arm_symbol_reg;
  reg [OFS_W-1:0] offset_reg;
  reg [M_W-1:0] block_reg;
  reg [BSEQ_W-1:0] sequence_reg;
  reg [TPOS_W-1:0] train_pos_reg;
  reg [LFSR_W-1:0] lfsr_x_reg;
  reg [LFSR_W-1:0] lfsr_y_reg;
  reg consumed_reg;
  reg seen_reg;
  reg [PENDING_W-1:0] pending_count_reg;
  reg [SYM_COUNT_W-1:0] next_symbol_reg;

  wire locked = (sync_state == STATE_LOCK);
  wire [P_W-1:0] spacing = spacing_current;
  wire [OFS_W-1:0] spacing_wide = {1'b0, spacing};

  // Lock start beat
  // The distance from the beat to the lock start is formed a stage early,
  // from the symbol index of stage 3 and the arm symbol that stage 4 will
  // hold, to keep the subtract off the tracker's one-cycle loop.
  wire [SYM_COUNT_W-1:0] arm_symbol_next = arm_valid ? arm_symbol : arm_symbol_reg;
  wire [SYM_COUNT_W-1:0] arm_distance_next = arm_symbol_next - symbol_3_reg;
  reg [POS_W-1:0] arm_lane_reg;
  reg arm_in_beat_reg;

  always @(posedge clk) begin
    arm_lane_reg     <= arm_distance_next[POS_W-1:0];
    arm_in_beat_reg  <= (arm_distance_next < {{(SYM_COUNT_W - COUNT_W) {1'b0}}, count_3_reg});
  end

  wire start = valid_4_reg & armed_reg & locked & arm_in_beat_reg;
  wire [OFS_W-1:0] arm_lanes = {{(OFS_W - POS_W) {1'b0}}, arm_lane_reg};
  wire arm_at_head = (arm_lanes == {OFS_W{1'b0}});
  wire active = valid_4_reg & ((sync_reg & locked) | start);

  // Head lane state
  wire [OFS_W-1:0] offset_now = start ? (arm_at_head ? {OFS_W{1'b0}} : spacing_wide - arm_lanes) : offset_reg;
  wire [M_W-1:0] block_now = start ? (arm_at_head ? {M_W{1'b0}} : last_block_current) : block_reg;
  wire [BSEQ_W-1:0] sequence_now = start ? (arm_at_head ? {BSEQ_W{1'b0}} : BLOCK_BEFORE) : sequence_reg;
  wire [TPOS_W-1:0] train_pos_now = start ? TRAIN_END : train_pos_reg;

  // Grid point of the beat
  wire [OFS_W-1:0] beat_end = offset_now + {{(OFS_W - COUNT_W) {1'b0}}, count_4_reg};
  wire offset_zero = (offset_now == {OFS_W{1'b0}});
  wire grid = offset_zero | (beat_end > spacing_wide);
  wire [OFS_W-1:0] grid_index = offset_zero ? {OFS_W{1'b0}} : spacing_wide - offset_now;
  wire last_block = (block_now == last_block_current);
  wire [M_W-1:0] block_after = last_block ? {M_W{1'b0}} : block_now + 1'b1;
  wire [M_W-1:0] grid_block = offset_zero ? block_now : block_after;
  wire [BSEQ_W-1:0] grid_sequence = offset_zero ? sequence_now : sequence_now + 1'b1;
  wire superframe = grid & (grid_block == {M_W{1'b0}});
  wire grid_training = (grid_block < {{(M_W - 3) {1'b0}}, train_blocks});
  wire [POS_W-1:0] grid_lane = head_4_reg + grid_index[POS_W-1:0];

  // Epoch flip
  wire enough = (pending_count_reg >= FLIP_SYMBOLS);
  wire flip_locked = active & superframe & commit_pending & ~consumed_reg & enough;
  wire flip_free = ~locked & commit_pending & ~consumed_reg;
  wire flip = flip_locked | flip_free;
  assign epoch_next = epoch_reg ^ flip;

  // Next state
  // A whole block passes after the grid point only when P is 16 and the grid
  // point is the head lane, so one compare catches it.
  wire [OFS_W-1:0] relative = {{(OFS_W - COUNT_W) {1'b0}}, count_4_reg} - grid_index;
  wire [OFS_W-1:0] relative_limit = flip_locked ? {1'b0, spacing_other} : spacing_wide;
  wire relative_wrap = (relative == relative_limit);
  wire end_wrap = (beat_end == spacing_wide);
  wire [M_W-1:0] grid_block_after = (grid_block == last_block_current) ? {M_W{1'b0}} : grid_block + 1'b1;

  reg [OFS_W-1:0] offset_next;
  reg [M_W-1:0] block_next;
  reg [BSEQ_W-1:0] sequence_next;
  reg [TPOS_W-1:0] train_pos_next;
  reg [LFSR_W-1:0] lfsr_x_next;
  reg [LFSR_W-1:0] lfsr_y_next;

  always @* begin
    offset_next    = offset_reg;
    block_next     = block_reg;
    sequence_next  = sequence_reg;
    train_pos_next = train_pos_reg;
    lfsr_x_next    = lfsr_x_reg;
    lfsr_y_next    = lfsr_y_reg;
    if (active) begin
      train_pos_next = training_add(train_pos_now, count_4_reg);
      if (grid) begin
        offset_next   = relative_wrap ? {OFS_W{1'b0}} : relative;
        block_next    = relative_wrap ? grid_block_after : grid_block;
        sequence_next = relative_wrap ? grid_sequence + 1'b1 : grid_sequence;
        if (superframe) begin
          train_pos_next = relative[TPOS_W-1:0];
          lfsr_x_next    = `PKD_PILOT_SEED_X;
          lfsr_y_next    = `PKD_PILOT_SEED_Y;
        end else if (!grid_training) begin
          lfsr_x_next = pilot_advance(lfsr_x_reg);
          lfsr_y_next = pilot_advance(lfsr_y_reg);
        end
      end else begin
        offset_next   = end_wrap ? {OFS_W{1'b0}} : beat_end;
        block_next    = end_wrap ? block_after : block_now;
        sequence_next = end_wrap ? sequence_now + 1'b1 : sequence_now;
      end
    end
  end

  // Commit symbol count
  wire counting = commit_pending & ~consumed_reg & seen_reg & valid_4_reg;
  wire [PENDING_W:0] pending_sum = {1'b0, pending_count_reg} + {{(PENDING_W + 1 - COUNT_W) {1'b0}}, count_4_reg};
  wire [PENDING_W-1:0] pending_next = (~commit_pending | consumed_reg) ? {PENDING_W{1'b0}} :
                                      ~counting ? pending_count_reg :
                                      (pending_sum >= {1'b0, FLIP_SYMBOLS}) ? FLIP_SYMBOLS :
                                      pending_sum[PENDING_W-1:0];

  always @(posedge clk) begin
    if (!aresetn) begin
      epoch_reg         <= 1'b0;
      sync_reg          <= 1'b0;
      armed_reg         <= 1'b0;
      offset_reg        <= {OFS_W{1'b0}};
      block_reg         <= {M_W{1'b0}};
      sequence_reg      <= {BSEQ_W{1'b0}};
      train_pos_reg     <= TRAIN_END;
      lfsr_x_reg        <= `PKD_PILOT_SEED_X;
      lfsr_y_reg        <= `PKD_PILOT_SEED_Y;
      consumed_reg      <= 1'b0;
      seen_reg          <= 1'b0;
      pending_count_reg <= {PENDING_W{1'b0}};
      next_symbol_reg   <= {SYM_COUNT_W{1'b0}};
    end else begin
      epoch_reg         <= epoch_next;
      sync_reg          <= locked & (sync_reg | start);
      armed_reg         <= locked & ~start & (armed_reg | arm_valid);
      offset_reg        <= offset_next;
      block_reg         <= block_next;
      sequence_reg      <= sequence_next;
      train_pos_reg     <= train_pos_next;
      lfsr_x_reg        <= lfsr_x_next;
      lfsr_y_reg        <= lfsr_y_next;
      consumed_reg      <= commit_pending & (consumed_reg | flip);
      seen_reg          <= commit_pending & ~consumed_reg;
      pending_count_reg <= pending_next;
      if (valid_4_reg) begin
        next_symbol_reg <= symbol_4_reg + {{(SYM_COUNT_W - COUNT_W) {1'b0}}, count_4_reg};
      end
    end
  end

  always @(posedge clk) begin
    arm_symbol_reg <= arm_symbol_next;
  end

  // ==========================================================================
  // Stage 5: tracker outputs
  // ==========================================================================
  reg                   valid_5_reg;
  reg                   sync_5_reg;
  reg                   flip_5_reg;
  reg                   flip_free_reg;
  reg                   expect_reg;
  reg [SYM_COUNT_W-1:0] expect_symbol_reg;
  reg [SYM_COUNT_W-1:0] flip_symbol_reg;
  reg [      LANES-1:0] lanes_5_reg;
  reg [      POS_W-1:0] head_5_reg;
  reg [     BEAT_W-1:0] data_5_reg;
  reg                   epoch_5_reg;
  reg [ `PKD_GEN_W-1:0] gen_5_reg;
  reg                   superframe_5_reg;
  reg                   grid_5_reg;
  reg                   grid_training_5_reg;
  reg [      POS_W-1:0] grid_lane_5_reg;
  reg [      POS_W-1:0] grid_index_5_reg;
  reg [            5:0] train_index_5_reg;
  reg [            1:0] pilot_x_5_reg;
  reg [            1:0] pilot_y_5_reg;
  reg [            7:0] offset_5_reg;
  reg [     BSEQ_W-1:0] sequence_5_reg;
  reg [     TPOS_W-1:0] train_pos_5_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      valid_5_reg   <= 1'b0;
      sync_5_reg    <= 1'b0;
      flip_5_reg    <= 1'b0;
      flip_free_reg <= 1'b0;
      expect_reg    <= 1'b0;
    end else begin
      valid_5_reg   <= valid_4_reg;
      sync_5_reg    <= active;
      flip_5_reg    <= flip_locked;
      flip_free_reg <= flip_free;
      expect_reg    <= active & superframe;
    end
  end

  always @(posedge clk) begin
    expect_symbol_reg   <= symbol_4_reg + {{(SYM_COUNT_W - OFS_W) {1'b0}}, grid_index} + PEAK_DISTANCE;
    flip_symbol_reg <= valid_4_reg ? symbol_4_reg : next_symbol_reg;
    lanes_5_reg <= lanes_4_reg;
    head_5_reg <= head_4_reg;
    data_5_reg <= data_4_reg;
    epoch_5_reg <= epoch_next;
    gen_5_reg <= lock_gen;
    superframe_5_reg <= superframe;
    grid_5_reg <= grid;
    grid_training_5_reg <= grid_training;
    grid_lane_5_reg <= grid_lane;
    grid_index_5_reg <= grid_index[POS_W-1:0];
    train_index_5_reg <= train_index[grid_block[1:0]*INDEX_W+:INDEX_W];
    pilot_x_5_reg <= pilot_code(lfsr_x_reg);
    pilot_y_5_reg <= pilot_code(lfsr_y_reg);
    offset_5_reg <= offset_now[7:0];
    sequence_5_reg <= sequence_now;
    train_pos_5_reg <= train_pos_now;
  end

  assign expect_valid  = expect_reg;
  assign expect_symbol = expect_symbol_reg;
  assign flip_unlocked = flip_free_reg;
  assign flip_symbol   = flip_symbol_reg;

  // ==========================================================================
  // Stage 6: training lookup, masks and tag
  // ==========================================================================
  wire [LANES-1:0] train_mask;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_mask
      localparam [POS_W-1:0] LANE_INDEX = lane;
      wire [POS_W-1:0] position = LANE_INDEX - head_5_reg;
      wire [TPOS_W:0] old_position = {1'b0, train_pos_5_reg} + {{(TPOS_W + 1 - POS_W) {1'b0}}, position};
      wire in_old = (old_position < {1'b0, TRAIN_END});
      wire in_new = superframe_5_reg & (position >= grid_index_5_reg);
      assign train_mask[lane] = lanes_5_reg[lane] & (in_old | in_new);
    end
  endgenerate

  wire [1:0] grid_code_x = grid_training_5_reg ? CODES_X[2*train_index_5_reg+:2] : pilot_x_5_reg;
  wire [1:0] grid_code_y = grid_training_5_reg ? CODES_Y[2*train_index_5_reg+:2] : pilot_y_5_reg;
  wire train_head = (train_pos_5_reg < TRAIN_END);

  wire [`PKD_MAX_LANES-1:0] lanes_wide = {{(`PKD_MAX_LANES - LANES) {1'b0}}, lanes_5_reg};
  wire [`PKD_MAX_LANES-1:0] mask_wide = {{(`PKD_MAX_LANES - LANES) {1'b0}}, train_mask};
  wire [LANE_W-1:0] head_wide = {{(LANE_W - POS_W) {1'b0}}, head_5_reg};
  wire [LANE_W-1:0] grid_lane_wide = {{(LANE_W - POS_W) {1'b0}}, grid_lane_5_reg};

  reg [`PKD_TAG_W-1:0] tag_next;

  always @* begin
    tag_next = {`PKD_TAG_W{1'b0}};
    tag_next[`PKD_TAG_LANE_VALID] = lanes_wide;
    tag_next[`PKD_TAG_HEAD_LANE] = head_wide;
    tag_next[`PKD_TAG_EPOCH] = epoch_5_reg;
    tag_next[`PKD_TAG_GEN] = gen_5_reg;
    if (sync_5_reg) begin
      tag_next[`PKD_TAG_SYNC] = 1'b1;
      tag_next[`PKD_TAG_SF_START] = superframe_5_reg;
      tag_next[`PKD_TAG_SF_LANE] = superframe_5_reg ? grid_lane_wide : {LANE_W{1'b0}};
      tag_next[`PKD_TAG_TRAIN_MASK] = mask_wide;
      tag_next[`PKD_TAG_TRAIN_INDEX] = train_head ? train_pos_5_reg[5:0] : 6'd0;
      tag_next[`PKD_TAG_GRID] = grid_5_reg;
      tag_next[`PKD_TAG_GRID_LANE] = grid_5_reg ? grid_lane_wide : {LANE_W{1'b0}};
      tag_next[`PKD_TAG_GRID_SYM_X] = grid_5_reg ? grid_code_x : 2'd0;
      tag_next[`PKD_TAG_GRID_SYM_Y] = grid_5_reg ? grid_code_y : 2'd0;
      tag_next[`PKD_TAG_BLOCK_OFS] = offset_5_reg;
      tag_next[`PKD_TAG_BLOCK_SEQ] = sequence_5_reg;
    end
  end

  reg                  valid_6_reg;
  reg                  flip_6_reg;
  reg [    BEAT_W-1:0] data_6_reg;
  reg [`PKD_TAG_W-1:0] tag_6_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      valid_6_reg <= 1'b0;
      flip_6_reg  <= 1'b0;
    end else begin
      valid_6_reg <= valid_5_reg;
      flip_6_reg  <= flip_5_reg;
    end
  end

  always @(posedge clk) begin
    data_6_reg <= data_5_reg;
    tag_6_reg  <= tag_next;
  end

  assign m_valid    = valid_6_reg;
  assign m_data     = data_6_reg;
  assign m_tag      = tag_6_reg;
  assign epoch_flip = flip_6_reg | flip_free_reg;

endmodule
