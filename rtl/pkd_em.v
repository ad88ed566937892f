// ============================================================================
// pkd_em.v : prior interpolation and parallel EM
// ============================================================================
`include "pkd_defines.vh"
`include "pkd_training.vh"

module pkd_em #(
    parameter LANES = 16
) (
    input  wire                  clk,
    input  wire                  aresetn,
    input  wire                  s_valid,
    input  wire [  48*LANES-1:0] s_data,
    input  wire [`PKD_TAG_W-1:0] s_tag,
    input  wire [`PKD_REC_W-1:0] s_rec_head,
    input  wire [`PKD_REC_W-1:0] s_rec_next,
    // Only the format and the EM fields are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`PKD_CFG_W-1:0] cfg_bank0,
    input  wire [`PKD_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                  m_valid,
    output wire [  48*LANES-1:0] m_data,
    output wire [`PKD_TAG_W-1:0] m_tag,
    output wire [  32*LANES-1:0] m_phase,
    output wire [          23:0] m_llr_scale
);

  // ==========================================================================
  // Widths, constants and timing
  // ==========================================================================
  localparam CPX_W = `PKD_SYM_CPX_W;
  localparam PHASE_W = `PKD_PHASE_W;
  localparam LEVEL_W = 11;
  localparam INDEX_W = 4;
  localparam MK_W = 30;
  localparam PAIRS = 15;
  localparam TRAIN_BITS = 2 * `PKD_TRAIN_LEN;

  localparam LATENCY = 58;
  localparam SCALE_AT = 3;
  localparam FIRST_ITER = 4;
  localparam ITER_STAGES = 18;
  localparam MK_LEAD = 4;
  localparam LLR_W = `PKD_REC_LLR_W;
  localparam LS_W = LLR_W - 8;
  localparam K_W = 24;
  localparam SHIFT_W = 4;
  localparam ROW_W = `PKD_TAG_W + 24;

  // ==========================================================================
  // Constant tables
  // ==========================================================================
  `include "pkd_em_levels.vh"

  localparam MID_W = LEVEL_W + 3;

  // Runs at elaboration only, so its body is left out of coverage.
  /* verilator coverage_off */
  function [PAIRS*MID_W-1:0] midpoint_row;
    input [1:0] fmt;
    integer pair_index;
    begin
      for (pair_index = 0; pair_index < PAIRS; pair_index = pair_index + 1) begin
        midpoint_row[pair_index*MID_W+:MID_W] = midpoint_eighths(fmt, pair_index[INDEX_W-1:0]);
      end
    end
  endfunction
  /* verilator coverage_on */

  // Tables per format, format 0 in the low bits
  localparam [4*LEVEL_W-1:0] SPACING_TABLE = {
    level_spacing(2'd3), level_spacing(2'd2), level_spacing(2'd1), level_spacing(2'd0)
  };
  localparam [4*PAIRS*MID_W-1:0] MIDPOINT_TABLE = {
    midpoint_row(2'd3), midpoint_row(2'd2), midpoint_row(2'd1), midpoint_row(2'd0)
  };

  // Training codes, bit 2t the I bit and bit 2t + 1 the Q bit of symbol t
  localparam [TRAIN_BITS-1:0] TRAIN_X = `PKD_TRAIN_CODES_X;
  localparam [TRAIN_BITS-1:0] TRAIN_Y = `PKD_TRAIN_CODES_Y;

  // ==========================================================================
  // Epoch of each lane
  // ==========================================================================
  // Lanes before the superframe start of a row keep the epoch of the row
  // before. The first row after reset or of a new generation has no row
  // before, so all its lanes take TAG_EPOCH.
  reg seen_reg;
  reg [`PKD_GEN_W-1:0] last_gen_reg;
  reg last_epoch_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      seen_reg       <= 1'b0;
      last_gen_reg   <= {`PKD_GEN_W{1'b0}};
      last_epoch_reg <= 1'b0;
    end else if (s_valid) begin
      seen_reg       <= 1'b1;
      last_gen_reg   <= s_tag[`PKD_TAG_GEN];
      last_epoch_reg <= s_tag[`PKD_TAG_EPOCH];
    end
  end

  wire row_epoch = s_tag[`PKD_TAG_EPOCH];
  wire has_previous = seen_reg && (s_tag[`PKD_TAG_GEN] == last_gen_reg);
  wire previous_epoch = has_previous ? last_epoch_reg : row_epoch;
  wire [3:0] sf_lane = s_tag[`PKD_TAG_SF_LANE];

  reg [LANES-1:0] lane_epoch;
  integer lane_index;

  always @* begin
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      if (s_tag[`PKD_TAG_SF_START] && (lane_index[3:0] < sf_lane)) begin
        lane_epoch[lane_index] = previous_epoch;
      end else begin
        lane_epoch[lane_index] = row_epoch;
      end
    end
  end

  // Lanes of the head record share the epoch of lane 0 and lanes of the next
  // record the row's, because a superframe start is always the grid lane.
  wire [1:0] format_bank0 = cfg_bank0[`PKD_CFG_FORMAT];
  wire [1:0] format_bank1 = cfg_bank1[`PKD_CFG_FORMAT];
  wire [1:0] format_head = lane_epoch[0] ? format_bank1 : format_bank0;
  wire [1:0] format_next = row_epoch ? format_bank1 : format_bank0;

  // Block split at the grid lane
  wire split = s_tag[`PKD_TAG_GRID] && (s_tag[`PKD_TAG_GRID_LANE] != 4'd0);
  wire [3:0] split_lane = s_tag[`PKD_TAG_GRID_LANE];

  // ==========================================================================
  // Stage 1: LLR scales, known lanes and training indices
  // ==========================================================================
  wire [LLR_W-1:0] llr_head = s_rec_head[`PKD_REC_LLR_SCALE];
  wire [LLR_W-1:0] llr_next = s_rec_next[`PKD_REC_LLR_SCALE];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LLR_W:0] llr_head_rounded = {1'b0, llr_head} + 29'd128;
  wire [LLR_W:0] llr_next_rounded = {1'b0, llr_next} + 29'd128;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [15:0] train_mask = s_tag[`PKD_TAG_TRAIN_MASK];
  reg [3:0] train_first;
  integer bit_index;

  always @* begin
    train_first = 4'd0;
    for (bit_index = 15; bit_index >= 0; bit_index = bit_index - 1) begin
      if (train_mask[bit_index]) begin
        train_first = bit_index[3:0];
      end
    end
  end

  reg [1:0] format_head_1_reg;
  reg [1:0] format_next_1_reg;
  reg [2*LANES-1:0] format_1_reg;
  reg [2*LANES-1:0] cand_1_reg;
  reg [2*LANES-1:0] iter_1_reg;
  reg [LS_W-1:0] ls_head_1_reg;
  reg [LS_W-1:0] ls_next_1_reg;
  reg [LANES-1:0] train_1_reg;
  reg [LANES-1:0] grid_1_reg;
  reg [6*LANES-1:0] train_index_1_reg;
  reg [1:0] grid_code_x_1_reg;
  reg [1:0] grid_code_y_1_reg;

  always @(posedge clk) begin
    format_head_1_reg <= format_head;
    format_next_1_reg <= format_next;
    ls_head_1_reg     <= llr_head_rounded[LLR_W] ? {LS_W{1'b1}} : llr_head_rounded[LLR_W-1:8];
    ls_next_1_reg     <= llr_next_rounded[LLR_W] ? {LS_W{1'b1}} : llr_next_rounded[LLR_W-1:8];
    grid_code_x_1_reg <= s_tag[`PKD_TAG_GRID_SYM_X];
    grid_code_y_1_reg <= s_tag[`PKD_TAG_GRID_SYM_Y];
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      if (lane_epoch[lane_index]) begin
        format_1_reg[2*lane_index+:2] <= format_bank1;
        cand_1_reg[2*lane_index+:2]   <= cfg_bank1[`PKD_CFG_EM_CAND];
        iter_1_reg[2*lane_index+:2]   <= cfg_bank1[`PKD_CFG_EM_ITER];
      end else begin
        format_1_reg[2*lane_index+:2] <= format_bank0;
        cand_1_reg[2*lane_index+:2]   <= cfg_bank0[`PKD_CFG_EM_CAND];
        iter_1_reg[2*lane_index+:2]   <= cfg_bank0[`PKD_CFG_EM_ITER];
      end
      train_1_reg[lane_index] <= train_mask[lane_index];
      grid_1_reg[lane_index] <= s_tag[`PKD_TAG_GRID]
                                && (s_tag[`PKD_TAG_GRID_LANE] == lane_index[3:0]);
      train_index_1_reg[6*lane_index+:6] <= s_tag[`PKD_TAG_TRAIN_INDEX]
                                            + {2'b00, lane_index[3:0]} - {2'b00, train_first};
    end
  end

  // ==========================================================================
  // Stage 2: pair scales and known symbol codes
  // ==========================================================================
  wire [LEVEL_W-1:0] spacing_head = SPACING_TABLE[format_head_1_reg*LEVEL_W+:LEVEL_W];
  wire [LEVEL_W-1:0] spacing_next = SPACING_TABLE[format_next_1_reg*LEVEL_W+:LEVEL_W];
  // LS is below 2^20 and D below 2^10, so K fits 24 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LS_W+LEVEL_W-1:0] scale_head_full = ls_head_1_reg * spacing_head + 31'd32;
  wire [LS_W+LEVEL_W-1:0] scale_next_full = ls_next_1_reg * spacing_next + 31'd32;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [K_W-1:0] scale_head_2_reg;
  reg [K_W-1:0] scale_next_2_reg;
  reg [1:0] format_head_2_reg;
  reg [1:0] format_next_2_reg;
  reg [2*LANES-1:0] format_2_reg;
  reg [2*LANES-1:0] cand_2_reg;
  reg [2*LANES-1:0] iter_2_reg;
  reg [LANES-1:0] known_2_reg;
  reg [2*LANES-1:0] code_x_2_reg;
  reg [2*LANES-1:0] code_y_2_reg;

  always @(posedge clk) begin
    scale_head_2_reg  <= scale_head_full[6+:K_W];
    scale_next_2_reg  <= scale_next_full[6+:K_W];
    format_head_2_reg <= format_head_1_reg;
    format_next_2_reg <= format_next_1_reg;
    format_2_reg      <= format_1_reg;
    cand_2_reg        <= cand_1_reg;
    iter_2_reg        <= iter_1_reg;
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      known_2_reg[lane_index] <= train_1_reg[lane_index] | grid_1_reg[lane_index];
      if (train_1_reg[lane_index]) begin
        code_x_2_reg[2*lane_index+:2] <= TRAIN_X[2*train_index_1_reg[6*lane_index+:6]+:2];
        code_y_2_reg[2*lane_index+:2] <= TRAIN_Y[2*train_index_1_reg[6*lane_index+:6]+:2];
      end else begin
        code_x_2_reg[2*lane_index+:2] <= grid_code_x_1_reg;
        code_y_2_reg[2*lane_index+:2] <= grid_code_y_1_reg;
      end
    end
  end

  // ==========================================================================
  // Row context to the iterations
  // ==========================================================================
  // Pair scales and their formats, kept per row until each iteration needs
  // its midpoint products. Entry k holds the row k cycles after s_valid.
  localparam CTX_W = 16 + 16 + 2 + 2;
  localparam CTX_DEPTH = FIRST_ITER + 2 * ITER_STAGES + MK_LEAD - 1;

  reg [CTX_W-1:0] ctx_reg[SCALE_AT:CTX_DEPTH];
  reg [SHIFT_W-1:0] shift_head_3_reg;
  reg [SHIFT_W-1:0] shift_next_3_reg;
  reg [SHIFT_W-1:0] shift_head_4_reg;
  reg [SHIFT_W-1:0] shift_next_4_reg;
  integer stage;

  // K as a 16-bit mantissa Kc and a shift hK
  function [SHIFT_W+15:0] normalize;
    input [K_W-1:0] value;
    integer position;
    // A normalized value leaves the top bits zero.
    /* verilator lint_off UNUSEDSIGNAL */
    integer shift_value;
    reg [SHIFT_W-1:0] shift;
    reg [K_W-1:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      shift = {SHIFT_W{1'b0}};
      shift_value = 0;
      for (position = 16; position < K_W; position = position + 1) begin
        if (value[position]) begin
          shift_value = position - 15;
          shift = shift_value[SHIFT_W-1:0];
        end
      end
      shifted   = value >> shift;
      normalize = {shift, shifted[15:0]};
    end
  endfunction

  wire [SHIFT_W+15:0] norm_head = normalize(scale_head_2_reg);
  wire [SHIFT_W+15:0] norm_next = normalize(scale_next_2_reg);

  always @(posedge clk) begin
    ctx_reg[SCALE_AT] <= {norm_head[15:0], norm_next[15:0], format_head_2_reg, format_next_2_reg};
    shift_head_3_reg  <= norm_head[SHIFT_W+15:16];
    shift_next_3_reg  <= norm_next[SHIFT_W+15:16];
    shift_head_4_reg  <= shift_head_3_reg;
    shift_next_4_reg  <= shift_next_3_reg;
    for (stage = SCALE_AT + 1; stage <= CTX_DEPTH; stage = stage + 1) begin
      ctx_reg[stage] <= ctx_reg[stage-1];
    end
  end

  // ==========================================================================
  // Lane context aligned to the prior
  // ==========================================================================
  reg [  LANES-1:0] known_3_reg;
  reg [2*LANES-1:0] code_x_3_reg;
  reg [2*LANES-1:0] code_y_3_reg;
  reg [2*LANES-1:0] format_3_reg;
  reg [2*LANES-1:0] cand_3_reg;
  reg [2*LANES-1:0] iter_3_reg;
  reg [2*LANES-1:0] format_4_reg;
  reg [2*LANES-1:0] cand_4_reg;
  reg [2*LANES-1:0] iter_4_reg;

  always @(posedge clk) begin
    known_3_reg  <= known_2_reg;
    code_x_3_reg <= code_x_2_reg;
    code_y_3_reg <= code_y_2_reg;
    format_3_reg <= format_2_reg;
    cand_3_reg   <= cand_2_reg;
    iter_3_reg   <= iter_2_reg;
    format_4_reg <= format_3_reg;
    cand_4_reg   <= cand_3_reg;
    iter_4_reg   <= iter_3_reg;
  end

  // ==========================================================================
  // Midpoint products, one set per iteration
  // ==========================================================================
  wire [PAIRS*MK_W-1:0] mk_head[0:2];
  wire [PAIRS*MK_W-1:0] mk_next[0:2];

  genvar pass;
  genvar pair;
  generate
    for (pass = 0; pass < 3; pass = pass + 1) begin : g_mk
      localparam TAP = FIRST_ITER + pass * ITER_STAGES + MK_LEAD - 1;
      // Only the formats of the early row and the scales of the later one are read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CTX_W-1:0] ctx_early = ctx_reg[TAP-1];
      wire [CTX_W-1:0] ctx_tap = ctx_reg[TAP];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [1:0] early_format_head = ctx_early[3:2];
      wire [1:0] early_format_next = ctx_early[1:0];
      wire signed [16:0] tap_head = {1'b0, ctx_tap[CTX_W-1-:16]};
      wire signed [16:0] tap_next = {1'b0, ctx_tap[19:4]};

      // The midpoints of each format are selected a cycle ahead, so that the
      // format bits, which load every pair, do not precede the products.
      reg [PAIRS*MID_W-1:0] midpoints_head_reg;
      reg [PAIRS*MID_W-1:0] midpoints_next_reg;

      always @(posedge clk) begin
        midpoints_head_reg <= MIDPOINT_TABLE[early_format_head*PAIRS*MID_W+:PAIRS*MID_W];
        midpoints_next_reg <= MIDPOINT_TABLE[early_format_next*PAIRS*MID_W+:PAIRS*MID_W];
      end

      reg [PAIRS*MK_W-1:0] head_reg;
      reg [PAIRS*MK_W-1:0] next_reg;

      for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
        wire signed [MID_W-1:0] midpoint_head = midpoints_head_reg[pair*MID_W+:MID_W];
        wire signed [MID_W-1:0] midpoint_next = midpoints_next_reg[pair*MID_W+:MID_W];

        // Both products fit in MK_W bits, so the top bit is a copy of the sign.
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [MK_W:0] product_head = midpoint_head * tap_head;
        wire signed [MK_W:0] product_next = midpoint_next * tap_next;
        /* verilator lint_on UNUSEDSIGNAL */

        always @(posedge clk) begin
          head_reg[pair*MK_W+:MK_W] <= product_head[MK_W-1:0];
          next_reg[pair*MK_W+:MK_W] <= product_next[MK_W-1:0];
        end
      end

      assign mk_head[pass] = head_reg;
      assign mk_next[pass] = next_reg;
    end
  endgenerate

  // ==========================================================================
  // Lanes
  // ==========================================================================
  wire [PHASE_W-1:0] lane_phase_x [0:LANES-1];
  wire [PHASE_W-1:0] lane_phase_y [0:LANES-1];
  wire [  CPX_W-1:0] lane_symbol_x[0:LANES-1];
  wire [  CPX_W-1:0] lane_symbol_y[0:LANES-1];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      pkd_em_lane #(
          .LANE(lane),
          .MK_W(MK_W)
      ) u_lane (
          .clk         (clk),
          .block_ofs   (s_tag[`PKD_TAG_BLOCK_OFS]),
          .split       (split),
          .split_lane  (split_lane),
          .rec_head    (s_rec_head),
          .rec_next    (s_rec_next),
          .symbol_x    (s_data[lane*CPX_W+:CPX_W]),
          .symbol_y    (s_data[(LANES+lane)*CPX_W+:CPX_W]),
          .known       (known_3_reg[lane]),
          .known_code_x(code_x_3_reg[2*lane+:2]),
          .known_code_y(code_y_3_reg[2*lane+:2]),
          .scale_head  ({shift_head_4_reg, ctx_reg[FIRST_ITER][CTX_W-1-:16]}),
          .scale_next  ({shift_next_4_reg, ctx_reg[FIRST_ITER][19:4]}),
          .format      (format_4_reg[2*lane+:2]),
          .cand        (cand_4_reg[2*lane+:2]),
          .iter        (iter_4_reg[2*lane+:2]),
          .mk_head_1   (mk_head[0]),
          .mk_next_1   (mk_next[0]),
          .mk_head_2   (mk_head[1]),
          .mk_next_2   (mk_next[1]),
          .mk_head_3   (mk_head[2]),
          .mk_next_3   (mk_next[2]),
          .phase_x     (lane_phase_x[lane]),
          .phase_y     (lane_phase_y[lane]),
          .symbol_out_x(lane_symbol_x[lane]),
          .symbol_out_y(lane_symbol_y[lane])
      );

      assign m_phase[lane*PHASE_W+:PHASE_W] = lane_phase_x[lane];
      assign m_phase[(LANES+lane)*PHASE_W+:PHASE_W] = lane_phase_y[lane];
      assign m_data[lane*CPX_W+:CPX_W] = lane_symbol_x[lane];
      assign m_data[(LANES+lane)*CPX_W+:CPX_W] = lane_symbol_y[lane];
    end
  endgenerate

  // ==========================================================================
  // Row pipeline
  // ==========================================================================
  reg [LATENCY-1:0] valid_reg;
  reg [ROW_W-1:0] row_reg[0:LATENCY-1];

  always @(posedge clk) begin
    if (!aresetn) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-2:0], s_valid};
    end
  end

  always @(posedge clk) begin
    row_reg[0] <= {s_tag, llr_head[LLR_W-1:4]};
    for (stage = 1; stage < LATENCY; stage = stage + 1) begin
      row_reg[stage] <= row_reg[stage-1];
    end
  end

  assign m_valid = valid_reg[LATENCY-1];
  assign m_tag = row_reg[LATENCY-1][ROW_W-1:24];
  assign m_llr_scale = row_reg[LATENCY-1][23:0];

endmodule
