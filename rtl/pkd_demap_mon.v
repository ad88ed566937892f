// ============================================================================
// pkd_demap_mon.v : pilot and data error monitors
// ============================================================================
`include "pkd_defines.vh"

module pkd_demap_mon #(
    parameter LANES = 16
) (
    input  wire                     clk,
    input  wire                     aresetn,
    input  wire                     s_valid,
    input  wire [     48*LANES-1:0] s_data,
    input  wire [     48*LANES-1:0] s_decision,
    // Only the lane, grid, sync and sequence fields are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `PKD_TAG_W-1:0] s_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [   `PKD_GEN_W-1:0] lock_gen,
    input  wire                     out_enable,
    input  wire [              3:0] avg_log2,
    output wire [              1:0] pilot_slip,
    output wire [             31:0] mon_snr,
    output wire [             31:0] mon_evm_pilot,
    output wire [             31:0] mon_evm_data,
    output wire [             15:0] mon_count,
    output wire [             23:0] n0_estimate,
    output wire                     n0_estimate_valid,
    output wire                     n0_update,
    output wire [             23:0] n0_update_value,
    output wire [  `PKD_BSEQ_W-1:0] n0_update_block,
    output wire [   `PKD_GEN_W-1:0] n0_update_gen
);

  // ==========================================================================
  // Widths and constants
  // ==========================================================================
  localparam SYM_W = `PKD_SYM_W;
  localparam CPX_W = `PKD_SYM_CPX_W;
  localparam MASK_W = `PKD_MAX_LANES;
  localparam LANE_W = `PKD_LANE_W;
  localparam GEN_W = `PKD_GEN_W;
  localparam BSEQ_W = `PKD_BSEQ_W;
  localparam ERR_W = SYM_W + 1;
  localparam SQ_W = 2 * ERR_W - 2;
  localparam SYMBOL_SUM_W = SQ_W + 1;
  localparam QUAD_SUM_W = SYMBOL_SUM_W + 2;
  localparam ROW_SUM_W = QUAD_SUM_W + 2;
  localparam COUNT_W = 5;
  localparam PILOT_ACC_W = 36;
  localparam ALONG_W = ERR_W + 1;
  localparam ALONG_SQ_W = 2 * ALONG_W - 3;
  localparam SQUARE_ACC_W = 37;
  localparam ALONG_ACC_W = 26;
  localparam POWER_W = 2 * ALONG_ACC_W - 3;
  localparam HALF_W = ALONG_ACC_W / 2;
  localparam CROSS_W = 2 * HALF_W + 1;
  localparam LOW_W = HALF_W + 1;
  localparam HIGH_W = POWER_W - LOW_W;
  localparam DATA_ACC_W = 45;
  localparam DATA_COUNT_W = 22;
  localparam WINDOW_W = 13;
  localparam QUOT_W = 45;
  localparam DEN_W = 37;
  localparam READ_W = 16;
  localparam N0_W = 24;
  localparam N0_SHIFT = 13;
  localparam QUADS = (LANES + 3) / 4;
  localparam LANE_SEL_W = (LANES > 1) ? $clog2(LANES) : 1;

  localparam [3:0] AVG_MIN = 4'd6;
  localparam [3:0] AVG_MAX = 4'd12;
  localparam signed [SYM_W:0] PILOT_AMP = `PKD_QPSK_AMP;
  localparam signed [ALONG_W-1:0] ALONG_NOMINAL = 2 * `PKD_QPSK_AMP;

  // ==========================================================================
  // Row qualification
  // ==========================================================================
  wire row_counted = s_valid && out_enable && s_tag[`PKD_TAG_SYNC] &&
      (s_tag[`PKD_TAG_GEN] == lock_gen);

  wire [MASK_W-1:0] lane_valid = s_tag[`PKD_TAG_LANE_VALID];
  wire [MASK_W-1:0] train_mask = s_tag[`PKD_TAG_TRAIN_MASK];
  wire grid = s_tag[`PKD_TAG_GRID];
  wire [LANE_W-1:0] grid_lane = s_tag[`PKD_TAG_GRID_LANE];
  wire [MASK_W-1:0] grid_onehot = grid ? (16'd1 << grid_lane) : 16'd0;
  wire [MASK_W-1:0] data_mask = lane_valid & ~train_mask & ~grid_onehot;
  wire has_pilot = grid && lane_valid[grid_lane];

  // The pilot starts the next block unless it sits in the head lane.
  wire [BSEQ_W-1:0] pilot_block = (grid_lane == {LANE_W{1'b0}}) ? s_tag[`PKD_TAG_BLOCK_SEQ] :
      s_tag[`PKD_TAG_BLOCK_SEQ] + 1'b1;

  // ==========================================================================
  // Stage 1: data errors, pilot select and lane count
  // ==========================================================================
  reg                  r1_valid_reg;
  reg                  r1_pilot_reg;
  reg [ 2*LANES*2*ERR_W-1:0] r1_data_err_reg;
  reg [       2*CPX_W-1:0] r1_pilot_sym_reg;
  reg [             1:0] r1_code_x_reg;
  reg [             1:0] r1_code_y_reg;

  reg [2*LANES*2*ERR_W-1:0] data_err;
  reg [COUNT_W-1:0] data_count;
  reg signed [ERR_W-1:0] part_err;
  integer pol;
  integer lane;
  integer dim;

  always @* begin
    data_count = {COUNT_W{1'b0}};
    part_err   = {ERR_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      data_count = data_count + {{(COUNT_W - 1) {1'b0}}, data_mask[lane]};
    end
    for (pol = 0; pol < 2; pol = pol + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        for (dim = 0; dim < 2; dim = dim + 1) begin
          part_err = $signed({s_data[(pol*LANES+lane)*CPX_W+dim*SYM_W+SYM_W-1],
                              s_data[(pol*LANES+lane)*CPX_W+dim*SYM_W+:SYM_W]}) -
              $signed({s_decision[(pol*LANES+lane)*CPX_W+dim*SYM_W+SYM_W-1],
                       s_decision[(pol*LANES+lane)*CPX_W+dim*SYM_W+:SYM_W]});
          data_err[((pol*LANES+lane)*2+dim)*ERR_W+:ERR_W] = data_mask[lane] ? part_err :
              {ERR_W{1'b0}};
        end
      end
    end
  end

  wire [LANE_SEL_W-1:0] pilot_lane = grid_lane[LANE_SEL_W-1:0];
  wire [24*LANES-1:0] data_x = s_data[0+:24*LANES];
  wire [24*LANES-1:0] data_y = s_data[24*LANES+:24*LANES];
  wire [CPX_W-1:0] pilot_sym_x = data_x[pilot_lane*CPX_W+:CPX_W];
  wire [CPX_W-1:0] pilot_sym_y = data_y[pilot_lane*CPX_W+:CPX_W];

  always @(posedge clk) begin
    if (!aresetn) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= row_counted;
    end
  end

  always @(posedge clk) begin
    r1_pilot_reg      <= has_pilot;
    r1_data_err_reg   <= data_err;
    r1_pilot_sym_reg  <= {pilot_sym_y, pilot_sym_x};
    r1_code_x_reg     <= s_tag[`PKD_TAG_GRID_SYM_X];
    r1_code_y_reg     <= s_tag[`PKD_TAG_GRID_SYM_Y];
  end

  // Row fields that the window needs only at stage 5
  wire [COUNT_W-1:0] r5_data_count;
  wire [ BSEQ_W-1:0] r5_block;
  wire [  GEN_W-1:0] r5_gen;
  wire               r5_pilot;

  pkd_delay #(
      .WIDTH(COUNT_W + BSEQ_W + GEN_W),
      .DEPTH(5)
  ) u_row_delay (
      .clk     (clk),
      .aresetn (aresetn),
      .in_data ({data_count, pilot_block, s_tag[`PKD_TAG_GEN]}),
      .out_data({r5_data_count, r5_block, r5_gen})
  );

  pkd_delay #(
      .WIDTH(1),
      .DEPTH(4)
  ) u_pilot_delay (
      .clk     (clk),
      .aresetn (aresetn),
      .in_data (r1_pilot_reg),
      .out_data(r5_pilot)
  );

  // ==========================================================================
  // Stage 2: data squares, pilot errors and slips
  // ==========================================================================
  reg                      r2_valid_reg;
  reg [2*LANES*2*SQ_W-1:0] r2_data_sq_reg;
  reg [       4*ERR_W-1:0] r2_pilot_err_reg;
  reg [               1:0] r2_code_x_reg;
  reg [               1:0] r2_code_y_reg;
  reg [               1:0] r2_slip_reg;

  reg [2*LANES*2*SQ_W-1:0] data_sq;
  reg [4*ERR_W-1:0] pilot_err;
  reg [1:0] slip;
  reg signed [ERR_W-1:0] err_part;
  // Errors stay within 2,636 in magnitude, so the top bits of a square are 0.
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [2*ERR_W-1:0] err_square;
  reg signed [ERR_W-1:0] pilot_err_part;
  reg signed [2*ERR_W-1:0] pilot_err_square;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [SYM_W:0] pilot_part;
  reg signed [SYM_W:0] known_part;
  reg code_bit;
  integer part;

  always @* begin
    err_part   = {ERR_W{1'b0}};
    err_square = {(2 * ERR_W) {1'b0}};
    pilot_part = {(SYM_W + 1) {1'b0}};
    known_part = {(SYM_W + 1) {1'b0}};
    code_bit   = 1'b0;
    for (part = 0; part < 4 * LANES; part = part + 1) begin
      err_part = r1_data_err_reg[part*ERR_W+:ERR_W];
      err_square = err_part * err_part;
      data_sq[part*SQ_W+:SQ_W] = err_square[SQ_W-1:0];
    end
    slip = 2'b00;
    for (pol = 0; pol < 2; pol = pol + 1) begin
      for (dim = 0; dim < 2; dim = dim + 1) begin
        pilot_part = $signed({r1_pilot_sym_reg[pol*CPX_W+dim*SYM_W+SYM_W-1],
                              r1_pilot_sym_reg[pol*CPX_W+dim*SYM_W+:SYM_W]});
        code_bit = (pol == 0) ? r1_code_x_reg[dim] : r1_code_y_reg[dim];
        known_part = code_bit ? PILOT_AMP : -PILOT_AMP;
        pilot_err[(pol*2+dim)*ERR_W+:ERR_W] = pilot_part - known_part;
        if (pilot_part[SYM_W] == code_bit) begin
          slip[pol] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      r2_valid_reg <= 1'b0;
    end else begin
      r2_valid_reg <= r1_valid_reg && out_enable;
    end
  end

  always @(posedge clk) begin
    r2_data_sq_reg    <= data_sq;
    r2_pilot_err_reg  <= pilot_err;
    r2_code_x_reg     <= r1_code_x_reg;
    r2_code_y_reg     <= r1_code_y_reg;
    r2_slip_reg       <= slip & {2{r1_valid_reg && r1_pilot_reg}};
  end

  // ==========================================================================
  // Stage 3: symbol sums and pilot squares
  // ==========================================================================
  reg                              r3_valid_reg;
  reg [2*LANES*SYMBOL_SUM_W-1:0] r3_symbol_sum_reg;
  reg [               4*SQ_W-1:0] r3_pilot_sq_reg;
  reg [            2*ALONG_W-1:0] r3_along_reg;
  reg [                      1:0] r3_slip_reg;

  reg [2*LANES*SYMBOL_SUM_W-1:0] symbol_sum;
  reg [4*SQ_W-1:0] pilot_sq;
  reg [2*ALONG_W-1:0] along;
  reg signed [ALONG_W-1:0] along_i;
  reg signed [ALONG_W-1:0] along_q;
  reg [1:0] pilot_code;
  integer symbol;

  always @* begin
    for (symbol = 0; symbol < 2 * LANES; symbol = symbol + 1) begin
      symbol_sum[symbol*SYMBOL_SUM_W+:SYMBOL_SUM_W] =
          {1'b0, r2_data_sq_reg[(2*symbol)*SQ_W+:SQ_W]} +
          {1'b0, r2_data_sq_reg[(2*symbol+1)*SQ_W+:SQ_W]};
    end
    pilot_err_part   = {ERR_W{1'b0}};
    pilot_err_square = {(2 * ERR_W) {1'b0}};
    for (part = 0; part < 4; part = part + 1) begin
      pilot_err_part = r2_pilot_err_reg[part*ERR_W+:ERR_W];
      pilot_err_square = pilot_err_part * pilot_err_part;
      pilot_sq[part*SQ_W+:SQ_W] = pilot_err_square[SQ_W-1:0];
    end

    // amplitude along the known point, the error's projection plus 724
    along_i    = {ALONG_W{1'b0}};
    along_q    = {ALONG_W{1'b0}};
    pilot_code = 2'b00;
    for (pol = 0; pol < 2; pol = pol + 1) begin
      pilot_code = (pol == 0) ? r2_code_x_reg : r2_code_y_reg;
      along_i = $signed({r2_pilot_err_reg[(pol*2)*ERR_W+ERR_W-1],
                         r2_pilot_err_reg[(pol*2)*ERR_W+:ERR_W]});
      along_q = $signed({r2_pilot_err_reg[(pol*2+1)*ERR_W+ERR_W-1],
                         r2_pilot_err_reg[(pol*2+1)*ERR_W+:ERR_W]});
      along[pol*ALONG_W+:ALONG_W] = (pilot_code[0] ? along_i : -along_i) +
          (pilot_code[1] ? along_q : -along_q) + ALONG_NOMINAL;
    end
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      r3_valid_reg <= 1'b0;
    end else begin
      r3_valid_reg <= r2_valid_reg && out_enable;
    end
  end

  always @(posedge clk) begin
    r3_symbol_sum_reg <= symbol_sum;
    r3_pilot_sq_reg   <= pilot_sq;
    r3_along_reg      <= along;
    r3_slip_reg       <= r2_slip_reg;
  end

  // ==========================================================================
  // Stage 4: sums of four symbols and the pilot error powers
  // ==========================================================================
  reg                            r4_valid_reg;
  reg [2*QUADS*QUAD_SUM_W-1:0] r4_quad_sum_reg;
  reg [     2*SYMBOL_SUM_W-1:0] r4_pilot_power_reg;
  reg [         2*ALONG_SQ_W-1:0] r4_along_sq_reg;
  reg [            2*ALONG_W-1:0] r4_along_reg;
  reg [                    1:0] r4_slip_reg;

  reg [2*QUADS*QUAD_SUM_W-1:0] quad_sum;
  reg [QUAD_SUM_W-1:0] quad_acc;
  integer quad;
  integer member;

  always @* begin
    quad_acc = {QUAD_SUM_W{1'b0}};
    for (pol = 0; pol < 2; pol = pol + 1) begin
      for (quad = 0; quad < QUADS; quad = quad + 1) begin
        quad_acc = {QUAD_SUM_W{1'b0}};
        for (member = 0; member < 4; member = member + 1) begin
          if (quad * 4 + member < LANES) begin
            quad_acc = quad_acc + {2'b00,
                                   r3_symbol_sum_reg[(pol*LANES+quad*4+member)*SYMBOL_SUM_W+:SYMBOL_SUM_W]};
          end
        end
        quad_sum[(pol*QUADS+quad)*QUAD_SUM_W+:QUAD_SUM_W] = quad_acc;
      end
    end
  end

  // u stays within 4,096 in magnitude, so its square fits 25 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [2*ALONG_W-1:0] along_square_x = $signed(r3_along_reg[0+:ALONG_W]) *
      $signed(r3_along_reg[0+:ALONG_W]);
  wire signed [2*ALONG_W-1:0] along_square_y = $signed(r3_along_reg[ALONG_W+:ALONG_W]) *
      $signed(r3_along_reg[ALONG_W+:ALONG_W]);
  /* verilator lint_on UNUSEDSIGNAL */

  wire [SYMBOL_SUM_W-1:0] pilot_power_x = {1'b0, r3_pilot_sq_reg[0*SQ_W+:SQ_W]} +
      {1'b0, r3_pilot_sq_reg[1*SQ_W+:SQ_W]};
  wire [SYMBOL_SUM_W-1:0] pilot_power_y = {1'b0, r3_pilot_sq_reg[2*SQ_W+:SQ_W]} +
      {1'b0, r3_pilot_sq_reg[3*SQ_W+:SQ_W]};

  always @(posedge clk) begin
    if (!aresetn) begin
      r4_valid_reg <= 1'b0;
    end else begin
      r4_valid_reg <= r3_valid_reg && out_enable;
    end
  end

  always @(posedge clk) begin
    r4_quad_sum_reg    <= quad_sum;
    r4_pilot_power_reg <= {pilot_power_y, pilot_power_x};
    r4_along_sq_reg    <= {along_square_y[ALONG_SQ_W-1:0], along_square_x[ALONG_SQ_W-1:0]};
    r4_along_reg       <= r3_along_reg;
    r4_slip_reg        <= r3_slip_reg;
  end

  // ==========================================================================
  // Stage 5: row sums and slip pulses
  // ==========================================================================
  reg                      r5_valid_reg;
  reg [   2*ROW_SUM_W-1:0] r5_row_sum_reg;
  reg [2*SYMBOL_SUM_W-1:0] r5_pilot_power_reg;
  reg [  2*ALONG_SQ_W-1:0] r5_along_sq_reg;
  reg [     2*ALONG_W-1:0] r5_along_reg;
  reg [               1:0] r5_slip_reg;

  reg [2*ROW_SUM_W-1:0] row_sum;
  reg [ROW_SUM_W-1:0] row_acc;

  always @* begin
    row_acc = {ROW_SUM_W{1'b0}};
    for (pol = 0; pol < 2; pol = pol + 1) begin
      row_acc = {ROW_SUM_W{1'b0}};
      for (quad = 0; quad < QUADS; quad = quad + 1) begin
        row_acc = row_acc + {2'b00, r4_quad_sum_reg[(pol*QUADS+quad)*QUAD_SUM_W+:QUAD_SUM_W]};
      end
      row_sum[pol*ROW_SUM_W+:ROW_SUM_W] = row_acc;
    end
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      r5_valid_reg <= 1'b0;
      r5_slip_reg  <= 2'b00;
    end else begin
      r5_valid_reg <= r4_valid_reg && out_enable;
      r5_slip_reg  <= r4_slip_reg;
    end
  end

  always @(posedge clk) begin
    r5_row_sum_reg     <= row_sum;
    r5_pilot_power_reg <= r4_pilot_power_reg;
    r5_along_sq_reg    <= r4_along_sq_reg;
    r5_along_reg       <= r4_along_reg;
  end

  // ==========================================================================
  // Window accumulation
  // ==========================================================================
  reg  [PILOT_ACC_W-1:0] pilot_acc_x_reg;
  reg  [PILOT_ACC_W-1:0] pilot_acc_y_reg;
  reg  [SQUARE_ACC_W-1:0] square_acc_x_reg;
  reg  [SQUARE_ACC_W-1:0] square_acc_y_reg;
  reg  [ ALONG_ACC_W-1:0] along_acc_x_reg;
  reg  [ ALONG_ACC_W-1:0] along_acc_y_reg;
  reg  [ DATA_ACC_W-1:0] data_acc_x_reg;
  reg  [ DATA_ACC_W-1:0] data_acc_y_reg;
  reg  [DATA_COUNT_W-1:0] data_count_reg;
  reg  [    WINDOW_W-1:0] pilot_count_reg;
  reg  [             3:0] window_log2_reg;
  reg  [       GEN_W-1:0] gen_seen_reg;

  reg                     final_valid_reg;
  reg  [PILOT_ACC_W-1:0] final_pilot_x_reg;
  reg  [PILOT_ACC_W-1:0] final_pilot_y_reg;
  reg  [SQUARE_ACC_W-1:0] final_square_x_reg;
  reg  [SQUARE_ACC_W-1:0] final_square_y_reg;
  reg  [ ALONG_ACC_W-1:0] final_along_x_reg;
  reg  [ ALONG_ACC_W-1:0] final_along_y_reg;
  reg  [ DATA_ACC_W-1:0] final_data_x_reg;
  reg  [ DATA_ACC_W-1:0] final_data_y_reg;
  reg  [DATA_COUNT_W-1:0] final_count_reg;
  reg  [             3:0] final_log2_reg;
  reg  [      BSEQ_W-1:0] final_block_reg;
  reg  [       GEN_W-1:0] final_gen_reg;

  wire [             3:0] avg_clamped = (avg_log2 < AVG_MIN) ? AVG_MIN :
      (avg_log2 > AVG_MAX) ? AVG_MAX : avg_log2;

  // A row in flight is dropped by a low out_enable in any cycle from its
  // arrival on, so the valid bits of the stages drop it as it passes.
  wire gen_change = (lock_gen != gen_seen_reg);
  wire window_drop = gen_change || !out_enable;
  wire row_add = r5_valid_reg && out_enable && (r5_gen == lock_gen) && !gen_change;
  wire window_first = (pilot_count_reg == {WINDOW_W{1'b0}});
  wire [3:0] window_log2 = window_first ? avg_clamped : window_log2_reg;
  wire [WINDOW_W-1:0] pilot_count_next = pilot_count_reg + 1'b1;
  wire window_full = r5_pilot && (pilot_count_next == ({{(WINDOW_W - 1) {1'b0}}, 1'b1} << window_log2));
  wire window_done = row_add && window_full;

  // The sums take the row unconditionally and the accumulators choose at
  // their inputs, because lock_gen arrives late from frame sync.
  wire [PILOT_ACC_W-1:0] pilot_sum_x = pilot_acc_x_reg +
      (r5_pilot ? {{(PILOT_ACC_W - SYMBOL_SUM_W) {1'b0}}, r5_pilot_power_reg[0+:SYMBOL_SUM_W]} :
       {PILOT_ACC_W{1'b0}});
  wire [PILOT_ACC_W-1:0] pilot_sum_y = pilot_acc_y_reg +
      (r5_pilot ? {{(PILOT_ACC_W - SYMBOL_SUM_W) {1'b0}}, r5_pilot_power_reg[SYMBOL_SUM_W+:SYMBOL_SUM_W]} :
       {PILOT_ACC_W{1'b0}});
  wire [SQUARE_ACC_W-1:0] square_sum_x = square_acc_x_reg +
      (r5_pilot ? {{(SQUARE_ACC_W - ALONG_SQ_W) {1'b0}}, r5_along_sq_reg[0+:ALONG_SQ_W]} :
       {SQUARE_ACC_W{1'b0}});
  wire [SQUARE_ACC_W-1:0] square_sum_y = square_acc_y_reg +
      (r5_pilot ? {{(SQUARE_ACC_W - ALONG_SQ_W) {1'b0}}, r5_along_sq_reg[ALONG_SQ_W+:ALONG_SQ_W]} :
       {SQUARE_ACC_W{1'b0}});
  wire [ALONG_ACC_W-1:0] along_sum_x = along_acc_x_reg +
      (r5_pilot ? {{(ALONG_ACC_W - ALONG_W) {r5_along_reg[ALONG_W-1]}}, r5_along_reg[0+:ALONG_W]} :
       {ALONG_ACC_W{1'b0}});
  wire [ALONG_ACC_W-1:0] along_sum_y = along_acc_y_reg +
      (r5_pilot ? {{(ALONG_ACC_W - ALONG_W) {r5_along_reg[2*ALONG_W-1]}}, r5_along_reg[ALONG_W+:ALONG_W]} :
       {ALONG_ACC_W{1'b0}});
  wire [DATA_ACC_W-1:0] data_sum_x = data_acc_x_reg +
      {{(DATA_ACC_W - ROW_SUM_W) {1'b0}}, r5_row_sum_reg[0+:ROW_SUM_W]};
  wire [DATA_ACC_W-1:0] data_sum_y = data_acc_y_reg +
      {{(DATA_ACC_W - ROW_SUM_W) {1'b0}}, r5_row_sum_reg[ROW_SUM_W+:ROW_SUM_W]};
  wire [DATA_COUNT_W-1:0] count_sum = data_count_reg +
      {{(DATA_COUNT_W - COUNT_W) {1'b0}}, r5_data_count};

  always @(posedge clk) begin
    if (!aresetn) begin
      pilot_acc_x_reg <= {PILOT_ACC_W{1'b0}};
      pilot_acc_y_reg <= {PILOT_ACC_W{1'b0}};
      square_acc_x_reg <= {SQUARE_ACC_W{1'b0}};
      square_acc_y_reg <= {SQUARE_ACC_W{1'b0}};
      along_acc_x_reg  <= {ALONG_ACC_W{1'b0}};
      along_acc_y_reg  <= {ALONG_ACC_W{1'b0}};
      data_acc_x_reg  <= {DATA_ACC_W{1'b0}};
      data_acc_y_reg  <= {DATA_ACC_W{1'b0}};
      data_count_reg  <= {DATA_COUNT_W{1'b0}};
      pilot_count_reg <= {WINDOW_W{1'b0}};
      window_log2_reg <= AVG_MIN;
      gen_seen_reg    <= {GEN_W{1'b0}};
      final_valid_reg <= 1'b0;
    end else begin
      gen_seen_reg    <= lock_gen;
      final_valid_reg <= window_done;
      if (window_drop || window_done) begin
        pilot_acc_x_reg <= {PILOT_ACC_W{1'b0}};
        pilot_acc_y_reg <= {PILOT_ACC_W{1'b0}};
        square_acc_x_reg <= {SQUARE_ACC_W{1'b0}};
        square_acc_y_reg <= {SQUARE_ACC_W{1'b0}};
        along_acc_x_reg  <= {ALONG_ACC_W{1'b0}};
        along_acc_y_reg  <= {ALONG_ACC_W{1'b0}};
        data_acc_x_reg  <= {DATA_ACC_W{1'b0}};
        data_acc_y_reg  <= {DATA_ACC_W{1'b0}};
        data_count_reg  <= {DATA_COUNT_W{1'b0}};
        pilot_count_reg <= {WINDOW_W{1'b0}};
      end else if (row_add) begin
        pilot_acc_x_reg <= pilot_sum_x;
        pilot_acc_y_reg <= pilot_sum_y;
        square_acc_x_reg <= square_sum_x;
        square_acc_y_reg <= square_sum_y;
        along_acc_x_reg  <= along_sum_x;
        along_acc_y_reg  <= along_sum_y;
        data_acc_x_reg  <= data_sum_x;
        data_acc_y_reg  <= data_sum_y;
        data_count_reg  <= count_sum;
        if (r5_pilot) begin
          pilot_count_reg <= pilot_count_next;
          if (window_first) begin
            window_log2_reg <= avg_clamped;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (window_done) begin
      final_pilot_x_reg <= pilot_sum_x;
      final_pilot_y_reg <= pilot_sum_y;
      final_square_x_reg <= square_sum_x;
      final_square_y_reg <= square_sum_y;
      final_along_x_reg  <= along_sum_x;
      final_along_y_reg  <= along_sum_y;
      final_data_x_reg  <= data_sum_x;
      final_data_y_reg  <= data_sum_y;
      final_count_reg   <= count_sum;
      final_log2_reg    <= window_log2;
      final_block_reg   <= r5_block;
      final_gen_reg     <= r5_gen;
    end
  end

  // ==========================================================================
  // Pilot amplitude squares and EVM readings without a quotient
  // ==========================================================================
  reg                  power_valid_reg;
  reg  [  POWER_W-1:0] outer_x_reg;
  reg  [  POWER_W-1:0] outer_y_reg;
  reg  [  CROSS_W-1:0] cross_x_reg;
  reg  [  CROSS_W-1:0] cross_y_reg;
  reg  [   READ_W-1:0] evm_pilot_x_reg;
  reg  [   READ_W-1:0] evm_pilot_y_reg;
  reg  [   BSEQ_W-1:0] block_reg;
  reg  [    GEN_W-1:0] update_gen_reg;

  // SU^2 is formed over two stages to meet timing. SU = H*2^13 + L with H
  // signed and L unsigned. H^2 and L^2 are placed side by side here and the
  // cross term 2*H*L*2^13 is added in the next stage. The sum is exact
  // modulo 2^POWER_W, and |SU| stays within 2^24, so SU^2 fits.
  wire signed [HALF_W-1:0] high_x = final_along_x_reg[ALONG_ACC_W-1:HALF_W];
  wire signed [HALF_W-1:0] high_y = final_along_y_reg[ALONG_ACC_W-1:HALF_W];
  wire [HALF_W-1:0] low_x = final_along_x_reg[HALF_W-1:0];
  wire [HALF_W-1:0] low_y = final_along_y_reg[HALF_W-1:0];

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [2*HALF_W-1:0] high_square_x = high_x * high_x;
  wire signed [2*HALF_W-1:0] high_square_y = high_y * high_y;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2*HALF_W-1:0] low_square_x = low_x * low_x;
  wire [2*HALF_W-1:0] low_square_y = low_y * low_y;
  wire signed [CROSS_W-1:0] cross_x = high_x * $signed({1'b0, low_x});
  wire signed [CROSS_W-1:0] cross_y = high_y * $signed({1'b0, low_y});

  wire [PILOT_ACC_W-1:0] evm_shift_x = final_pilot_x_reg >> (final_log2_reg + 4'd2);
  wire [PILOT_ACC_W-1:0] evm_shift_y = final_pilot_y_reg >> (final_log2_reg + 4'd2);

  always @(posedge clk) begin
    if (!aresetn) begin
      power_valid_reg <= 1'b0;
    end else begin
      power_valid_reg <= final_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (final_valid_reg) begin
      outer_x_reg <= {high_square_x[POWER_W-2*HALF_W-1:0], low_square_x};
      outer_y_reg <= {high_square_y[POWER_W-2*HALF_W-1:0], low_square_y};
      cross_x_reg <= cross_x;
      cross_y_reg <= cross_y;
      evm_pilot_x_reg <= (|evm_shift_x[PILOT_ACC_W-1:READ_W]) ? {READ_W{1'b1}} :
          evm_shift_x[READ_W-1:0];
      evm_pilot_y_reg <= (|evm_shift_y[PILOT_ACC_W-1:READ_W]) ? {READ_W{1'b1}} :
          evm_shift_y[READ_W-1:0];
      block_reg <= final_block_reg;
      update_gen_reg <= final_gen_reg;
    end
  end

  // ==========================================================================
  // Amplitude power means and SNR numerators
  // ==========================================================================
  reg                   mean_valid_reg;
  reg  [   POWER_W-1:0] power_mean_x_reg;
  reg  [   POWER_W-1:0] power_mean_y_reg;
  reg  [    QUOT_W-1:0] snr_numer_x_reg;
  reg  [    QUOT_W-1:0] snr_numer_y_reg;
  reg  [    HIGH_W-1:0] power_high_x_reg;
  reg  [    HIGH_W-1:0] power_high_y_reg;
  reg  [LOW_W:N0_SHIFT] low_top_reg;
  reg  [     DEN_W-1:0] count_denom_reg;

  // Cross terms
  wire [POWER_W-1:0] cross_term_x = {{(POWER_W - CROSS_W - HALF_W - 1) {cross_x_reg[CROSS_W-1]}},
                                     cross_x_reg, {(HALF_W + 1) {1'b0}}};
  wire [POWER_W-1:0] cross_term_y = {{(POWER_W - CROSS_W - HALF_W - 1) {cross_y_reg[CROSS_W-1]}},
                                     cross_y_reg, {(HALF_W + 1) {1'b0}}};
  wire [POWER_W-1:0] power_x = outer_x_reg + cross_term_x;
  wire [POWER_W-1:0] power_y = outer_y_reg + cross_term_y;

  // The cross terms are zero below bit LOW_W, so the low bits of the N0
  // divisor sum come from the squares alone and are added a stage early. Only
  // the carry and the bits that the shift keeps are registered.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LOW_W:0] low_total = {1'b0, outer_x_reg[LOW_W-1:0]} + {1'b0, outer_y_reg[LOW_W-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // The SNR numerators stay within 2^41, so their dropped top bits are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POWER_W-1:0] snr_numer_x = power_x >> (final_log2_reg - 4'd5);
  wire [POWER_W-1:0] snr_numer_y = power_y >> (final_log2_reg - 4'd5);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!aresetn) begin
      mean_valid_reg <= 1'b0;
    end else begin
      mean_valid_reg <= power_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (power_valid_reg) begin
      power_mean_x_reg <= power_x >> final_log2_reg;
      power_mean_y_reg <= power_y >> final_log2_reg;
      snr_numer_x_reg <= snr_numer_x[QUOT_W-1:0];
      snr_numer_y_reg <= snr_numer_y[QUOT_W-1:0];
      power_high_x_reg <= power_x[POWER_W-1:LOW_W];
      power_high_y_reg <= power_y[POWER_W-1:LOW_W];
      low_top_reg <= low_total[LOW_W:N0_SHIFT];
      count_denom_reg <= {{(DEN_W - DATA_COUNT_W - 2) {1'b0}}, final_count_reg, 2'b00};
    end
  end

  // ==========================================================================
  // Variances and the N0 numerator
  // ==========================================================================
  reg                 start_reg;
  reg  [   DEN_W-1:0] spread_x_reg;
  reg  [   DEN_W-1:0] spread_y_reg;
  reg  [  QUOT_W-1:0] n0_numer_reg;
  reg  [   DEN_W-1:0] n0_denom_reg;

  // V = SQ - floor(SU^2 / 2^A) is never negative and never above SQ, so it
  // fits DEN_W bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POWER_W-1:0] spread_x = {{(POWER_W - SQUARE_ACC_W) {1'b0}}, final_square_x_reg} - power_mean_x_reg;
  wire [POWER_W-1:0] spread_y = {{(POWER_W - SQUARE_ACC_W) {1'b0}}, final_square_y_reg} - power_mean_y_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DEN_W:0] spread_total = {1'b0, spread_x[DEN_W-1:0]} + {1'b0, spread_y[DEN_W-1:0]};

  // The low carry enters both LSBs of an add one bit wider, so that synthesis
  // builds one carry chain and not a second one for a carry input. The upper
  // sum and the shift fit the cycle only without the low bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HIGH_W+1:0] high_total = {1'b0, power_high_x_reg, low_top_reg[LOW_W]} +
      {1'b0, power_high_y_reg, low_top_reg[LOW_W]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Sum from bit N0_SHIFT up, shifted by A
  wire [POWER_W:N0_SHIFT] power_total = {high_total[HIGH_W+1:1], low_top_reg[LOW_W-1:N0_SHIFT]};
  wire [POWER_W:N0_SHIFT] n0_denom = power_total >> final_log2_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      start_reg <= 1'b0;
    end else begin
      start_reg <= mean_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (mean_valid_reg) begin
      spread_x_reg <= spread_x[DEN_W-1:0];
      spread_y_reg <= spread_y[DEN_W-1:0];
      n0_numer_reg <= {{(QUOT_W - DEN_W - 7) {1'b0}}, spread_total, 6'd0};
      n0_denom_reg <= n0_denom;
    end
  end

  // ==========================================================================
  // Quotients
  // ==========================================================================
  // All five start together and have one width, so they finish together.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] div_done;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QUOT_W-1:0] snr_quot_x;
  wire [QUOT_W-1:0] snr_quot_y;
  wire [QUOT_W-1:0] evm_quot_x;
  wire [QUOT_W-1:0] evm_quot_y;
  wire [QUOT_W-1:0] n0_quot;
  // The dividers are known idle at every start, because a window spans at
  // least 64 pilots and so at least 64 cycles.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] div_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  pkd_seq_div #(
      .NUM_W(QUOT_W),
      .DEN_W(DEN_W)
  ) u_snr_x (
      .clk    (clk),
      .aresetn(aresetn),
      .start  (start_reg),
      .numer  (snr_numer_x_reg),
      .denom  (spread_x_reg),
      .busy   (div_busy[0]),
      .done   (div_done[0]),
      .quot   (snr_quot_x)
  );

  pkd_seq_div #(
      .NUM_W(QUOT_W),
      .DEN_W(DEN_W)
  ) u_snr_y (
      .clk    (clk),
      .aresetn(aresetn),
      .start  (start_reg),
      .numer  (snr_numer_y_reg),
      .denom  (spread_y_reg),
      .busy   (div_busy[1]),
      .done   (div_done[1]),
      .quot   (snr_quot_y)
  );

  pkd_seq_div #(
      .NUM_W(QUOT_W),
      .DEN_W(DEN_W)
  ) u_evm_x (
      .clk    (clk),
      .aresetn(aresetn),
      .start  (start_reg),
      .numer  (final_data_x_reg),
      .denom  (count_denom_reg),
      .busy   (div_busy[2]),
      .done   (div_done[2]),
      .quot   (evm_quot_x)
  );

  pkd_seq_div #(
      .NUM_W(QUOT_W),
      .DEN_W(DEN_W)
  ) u_evm_y (
      .clk    (clk),
      .aresetn(aresetn),
      .start  (start_reg),
      .numer  (final_data_y_reg),
      .denom  (count_denom_reg),
      .busy   (div_busy[3]),
      .done   (div_done[3]),
      .quot   (evm_quot_y)
  );

  pkd_seq_div #(
      .NUM_W(QUOT_W),
      .DEN_W(DEN_W)
  ) u_n0 (
      .clk    (clk),
      .aresetn(aresetn),
      .start  (start_reg),
      .numer  (n0_numer_reg),
      .denom  (n0_denom_reg),
      .busy   (div_busy[4]),
      .done   (div_done[4]),
      .quot   (n0_quot)
  );

  wire n0_over = |n0_quot[QUOT_W-1:N0_W];
  wire n0_zero = ~|n0_quot[N0_W-1:0];
  wire [N0_W-1:0] n0_value = n0_over ? {N0_W{1'b1}} :
      n0_zero ? {{(N0_W - 1) {1'b0}}, 1'b1} : n0_quot[N0_W-1:0];

  // ==========================================================================
  // Readings
  // ==========================================================================
  reg [READ_W-1:0] snr_x_reg;
  reg [READ_W-1:0] snr_y_reg;
  reg [READ_W-1:0] evm_data_x_reg;
  reg [READ_W-1:0] evm_data_y_reg;
  reg [READ_W-1:0] evm_out_x_reg;
  reg [READ_W-1:0] evm_out_y_reg;
  reg [  N0_W-1:0] estimate_out_reg;
  reg              estimate_valid_reg;
  reg [READ_W-1:0] count_reg;
  reg              update_reg;
  reg [BSEQ_W-1:0] update_block_reg;
  reg [ GEN_W-1:0] update_gen_out_reg;

  function [READ_W-1:0] sat_read;
    input [QUOT_W-1:0] value;
    begin
      sat_read = (|value[QUOT_W-1:READ_W]) ? {READ_W{1'b1}} : value[READ_W-1:0];
    end
  endfunction

  always @(posedge clk) begin
    if (!aresetn) begin
      snr_x_reg          <= {READ_W{1'b0}};
      snr_y_reg          <= {READ_W{1'b0}};
      evm_data_x_reg     <= {READ_W{1'b0}};
      evm_data_y_reg     <= {READ_W{1'b0}};
      evm_out_x_reg      <= {READ_W{1'b0}};
      evm_out_y_reg      <= {READ_W{1'b0}};
      estimate_out_reg   <= {N0_W{1'b0}};
      estimate_valid_reg <= 1'b0;
      count_reg          <= {READ_W{1'b0}};
      update_reg         <= 1'b0;
      update_block_reg   <= {BSEQ_W{1'b0}};
      update_gen_out_reg <= {GEN_W{1'b0}};
    end else begin
      update_reg <= div_done[0];
      if (div_done[0]) begin
        snr_x_reg          <= sat_read(snr_quot_x);
        snr_y_reg          <= sat_read(snr_quot_y);
        evm_data_x_reg     <= sat_read(evm_quot_x);
        evm_data_y_reg     <= sat_read(evm_quot_y);
        evm_out_x_reg      <= evm_pilot_x_reg;
        evm_out_y_reg      <= evm_pilot_y_reg;
        estimate_out_reg   <= n0_value;
        estimate_valid_reg <= 1'b1;
        count_reg          <= count_reg + 1'b1;
        update_block_reg   <= block_reg;
        update_gen_out_reg <= update_gen_reg;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign pilot_slip        = r5_slip_reg;
  assign mon_snr           = {snr_y_reg, snr_x_reg};
  assign mon_evm_pilot     = {evm_out_y_reg, evm_out_x_reg};
  assign mon_evm_data      = {evm_data_y_reg, evm_data_x_reg};
  assign mon_count         = count_reg;
  assign n0_estimate       = estimate_out_reg;
  assign n0_estimate_valid = estimate_valid_reg;
  assign n0_update         = update_reg;
  assign n0_update_value   = estimate_out_reg;
  assign n0_update_block   = update_block_reg;
  assign n0_update_gen     = update_gen_out_reg;

endmodule
