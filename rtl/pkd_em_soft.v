// ============================================================================
// pkd_em_soft.v : EM soft symbol of one axis
// ============================================================================
`include "pkd_defines.vh"

module pkd_em_soft #(
    parameter PROD_W   = 29,
    parameter MK_W     = 30,
    parameter SUBTRACT = 0
) (
    input  wire                      clk,
    input  wire signed [ PROD_W-1:0] prod_first,
    input  wire signed [ PROD_W-1:0] prod_second,
    input  wire        [        1:0] format,
    input  wire        [        1:0] cand,
    input  wire        [       19:0] scale,
    input  wire                      use_next,
    input  wire                      known,
    input  wire                      known_bit,
    input  wire        [15*MK_W-1:0] mk_head,
    input  wire        [15*MK_W-1:0] mk_next,
    output wire signed [       15:0] u_out,
    output wire signed [       15:0] xbar_out
);

  // ==========================================================================
  // Widths and constants
  // ==========================================================================
  localparam U_W = 16;
  localparam LEVEL_W = 11;
  localparam INDEX_W = 4;
  localparam LEVEL_N = 1 << INDEX_W;
  localparam POS_W = 5;
  localparam THRESH_N = 31;
  localparam SUM_W = PROD_W + 1;
  localparam UK_W = U_W + 17;
  localparam SHIFT_W = 4;
  localparam SHIFT_MAX = 8;
  localparam KC_HALF_W = 8;
  localparam UKH_W = U_W + KC_HALF_W + 1;
  localparam DIFF_W = UK_W + 1 + SHIFT_MAX;
  localparam RATIO_W = DIFF_W - 16;
  localparam Z_W = 18;
  localparam T_W = Z_W + 1;
  localparam WEIGHT_IDX_W = 10;
  localparam WEIGHT_W = 15;
  localparam DELTA_W = 12;
  localparam WPROD_W = DELTA_W + WEIGHT_W + 1;
  localparam INV_IDX_W = 9;
  localparam INV_N = 1 << INV_IDX_W;
  localparam INV_W = 15;

  localparam signed [U_W-1:0] KNOWN_HIGH = 16'sd2896;
  localparam signed [U_W-1:0] KNOWN_LOW = -16'sd2896;

  localparam signed [RATIO_W-1:0] RATIO_HIGH = 65535;
  localparam signed [RATIO_W-1:0] RATIO_LOW = -65536;

  // which pair ratios form the weight of the first candidate
  localparam [1:0] A_POS_Z1 = 2'd0;
  localparam [1:0] A_NEG_Z1 = 2'd1;
  localparam [1:0] A_POS_Z2 = 2'd2;

  // and of the second candidate
  localparam [1:0] B_NEG_Z2 = 2'd0;
  localparam [1:0] B_NEG_SUM = 2'd1;
  localparam [1:0] B_POS_SUM = 2'd2;

  // ==========================================================================
  // Constellation
  // ==========================================================================
  `include "pkd_em_levels.vh"

  // The table functions run at elaboration only, so their bodies are left
  // out of coverage.
  /* verilator coverage_off */

  // Thresholds in eighths, levels on even q and midpoints on odd q.
  function signed [U_W-1:0] threshold;
    input [1:0] fmt;
    /* verilator lint_off UNUSEDSIGNAL */
    input integer q;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [INDEX_W-1:0] low;
    reg signed [LEVEL_W-1:0] low_level;
    reg signed [LEVEL_W-1:0] high_level;
    reg signed [U_W-1:0] low_value;
    reg signed [U_W-1:0] high_value;
    begin
      low = q[INDEX_W:1];
      low_level = level_value(fmt, low);
      high_level = level_value(fmt, low + 4'd1);
      low_value = {{(U_W - LEVEL_W) {low_level[LEVEL_W-1]}}, low_level};
      high_value = {{(U_W - LEVEL_W) {high_level[LEVEL_W-1]}}, high_level};
      if (q[0]) begin
        threshold = (low_value + high_value) <<< 2;
      end else begin
        threshold = low_value <<< 3;
      end
    end
  endfunction

  function [THRESH_N*U_W-1:0] threshold_row;
    input [1:0] fmt;
    integer q;
    begin
      for (q = 0; q < THRESH_N; q = q + 1) begin
        threshold_row[q*U_W+:U_W] = threshold(fmt, q);
      end
    end
  endfunction

  function [THRESH_N-1:0] threshold_used_row;
    input [1:0] fmt;
    integer q;
    begin
      for (q = 0; q < THRESH_N; q = q + 1) begin
        threshold_used_row[q] = (q < (4 << fmt) - 1);
      end
    end
  endfunction
  /* verilator coverage_on */

  // Tables per format, format 0 in the low bits
  localparam [4*LEVEL_N*LEVEL_W-1:0] LEVEL_TABLE = {
    level_row(2'd3), level_row(2'd2), level_row(2'd1), level_row(2'd0)
  };
  localparam [4*THRESH_N*U_W-1:0] THRESHOLD_TABLE = {
    threshold_row(2'd3), threshold_row(2'd2), threshold_row(2'd1), threshold_row(2'd0)
  };
  localparam [4*THRESH_N-1:0] THRESHOLD_USED_TABLE = {
    threshold_used_row(2'd3),
    threshold_used_row(2'd2),
    threshold_used_row(2'd1),
    threshold_used_row(2'd0)
  };

  // ==========================================================================
  // Normalizer table
  // ==========================================================================
  // Entry g is 2^15/(1 + (g + 0.5)/256), rounded. The divide is on constants.
  // Both functions run at elaboration only and are left out of coverage.
  /* verilator coverage_off */
  function [INV_W-1:0] inv_entry;
    input integer g;
    reg [31:0] half_bin;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [31:0] quot;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      half_bin = 32'd513 + 2 * g;
      quot = ((32'd1 << 25) + half_bin) / (half_bin << 1);
      inv_entry = quot[INV_W-1:0];
    end
  endfunction

  function [INV_W*INV_N-1:0] inv_row;
    input integer entries;
    integer g;
    begin
      inv_row = {(INV_W * INV_N) {1'b0}};
      for (g = 0; g < entries; g = g + 1) begin
        inv_row[g*INV_W+:INV_W] = inv_entry(g);
      end
    end
  endfunction
  /* verilator coverage_on */

  localparam [INV_W*INV_N-1:0] INV_TABLE = inv_row(INV_N);

  // ==========================================================================
  // Stage A: derotated value and threshold compares
  // ==========================================================================
  wire signed [SUM_W-1:0] first_wide = {prod_first[PROD_W-1], prod_first};
  wire signed [SUM_W-1:0] second_wide = {prod_second[PROD_W-1], prod_second};
  wire signed [SUM_W-1:0] round_half = {{(SUM_W - 12) {1'b0}}, 12'h800};
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] rounded_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (SUBTRACT != 0) begin : g_difference
      assign rounded_sum = first_wide - second_wide + round_half;
    end else begin : g_sum
      assign rounded_sum = first_wide + second_wide + round_half;
    end
  endgenerate

  // |u| stays below 2^15 because |y| < 2^11·sqrt(2) and the table is below one.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-13:0] u_full = rounded_sum[SUM_W-1:12];
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [U_W-1:0] u_value = u_full[U_W-1:0];

  wire [THRESH_N*U_W-1:0] thresholds = THRESHOLD_TABLE[format*THRESH_N*U_W+:THRESH_N*U_W];
  wire [THRESH_N-1:0] thresholds_used = THRESHOLD_USED_TABLE[format*THRESH_N+:THRESH_N];
  wire [THRESH_N-1:0] above;

  genvar q_index;
  generate
    for (q_index = 0; q_index < THRESH_N; q_index = q_index + 1) begin : g_thresh
      wire signed [U_W-1:0] bound = thresholds[q_index*U_W+:U_W];
      assign above[q_index] = thresholds_used[q_index] && (u_value >= bound);
    end
  endgenerate

  reg signed [U_W-1:0] a_u_reg;
  reg [THRESH_N-1:0] a_above_reg;
  reg [1:0] a_format_reg;
  reg [1:0] a_cand_reg;
  reg [SHIFT_W-1:0] a_shift_reg;
  reg a_use_next_reg;
  reg a_known_reg;
  reg a_known_bit_reg;

  // Each partial product of u·Kc reads its own kept copy of its byte of Kc.
  // Synthesis would otherwise join these bits with the equal context bits of
  // the other soft units of both chains, and one register would drive every
  // partial product row of the lane.
  (* keep *) reg [KC_HALF_W-1:0] a_scale_low_reg;
  (* keep *) reg [KC_HALF_W-1:0] a_scale_high_reg;

  always @(posedge clk) begin
    a_u_reg          <= u_value;
    a_above_reg      <= above;
    a_format_reg     <= format;
    a_cand_reg       <= cand;
    a_shift_reg      <= scale[19:16];
    a_scale_low_reg  <= scale[KC_HALF_W-1:0];
    a_scale_high_reg <= scale[2*KC_HALF_W-1:KC_HALF_W];
    a_use_next_reg   <= use_next;
    a_known_reg      <= known;
    a_known_bit_reg  <= known_bit;
  end

  // ==========================================================================
  // Stage L: candidate window and u·Kc
  // ==========================================================================
  reg [POS_W-1:0] position;
  integer bit_index;

  always @* begin
    position = {POS_W{1'b0}};
    for (bit_index = 0; bit_index < THRESH_N; bit_index = bit_index + 1) begin
      position = position + {{(POS_W - 1) {1'b0}}, a_above_reg[bit_index]};
    end
  end

  wire [INDEX_W-1:0] nearest = position[POS_W-1:1];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POS_W:0] position_up = {1'b0, position} + 6'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [INDEX_W:0] levels_below = position_up[POS_W:1];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [INDEX_W:0] level_count = 5'd2 << a_format_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [INDEX_W-1:0] last_level = level_count[INDEX_W-1:0] - 4'd1;
  wire [INDEX_W-1:0] last_pair = level_count[INDEX_W-1:0] - 4'd2;

  reg [INDEX_W-1:0] other_a;
  reg [INDEX_W-1:0] other_b;
  reg [INDEX_W-1:0] pair_first;
  reg [INDEX_W-1:0] pair_second;
  reg [1:0] combo_a;
  reg [1:0] combo_b;
  reg valid_a;
  reg valid_b;
  reg [INDEX_W-1:0] bracket;

  always @* begin
    other_a     = nearest;
    other_b     = nearest;
    pair_first  = {INDEX_W{1'b0}};
    pair_second = {INDEX_W{1'b0}};
    combo_a     = A_POS_Z1;
    combo_b     = B_NEG_Z2;
    valid_a     = 1'b0;
    valid_b     = 1'b0;

    if (levels_below == {(INDEX_W + 1) {1'b0}}) begin
      bracket = {INDEX_W{1'b0}};
    end else if (levels_below > {1'b0, last_level}) begin
      bracket = last_pair;
    end else begin
      bracket = levels_below[INDEX_W-1:0] - 4'd1;
    end

    if (a_cand_reg == `PKD_CAND_4 || (a_cand_reg != `PKD_CAND_1 && a_format_reg == `PKD_FMT_QPSK))
    begin
      // two levels
      valid_a    = 1'b1;
      pair_first = bracket;
      if (nearest == bracket) begin
        other_a = bracket + 4'd1;
        combo_a = A_NEG_Z1;
      end else begin
        other_a = bracket;
        combo_a = A_POS_Z1;
      end
    end else if (a_cand_reg != `PKD_CAND_1) begin
      // three levels
      valid_a = 1'b1;
      valid_b = 1'b1;
      if (nearest == {INDEX_W{1'b0}}) begin
        other_a     = 4'd1;
        other_b     = 4'd2;
        pair_first  = 4'd0;
        pair_second = 4'd1;
        combo_a     = A_NEG_Z1;
        combo_b     = B_NEG_SUM;
      end else if (nearest == last_level) begin
        other_a     = last_level - 4'd1;
        other_b     = last_level - 4'd2;
        pair_first  = last_level - 4'd2;
        pair_second = last_level - 4'd1;
        combo_a     = A_POS_Z2;
        combo_b     = B_POS_SUM;
      end else begin
        other_a     = nearest - 4'd1;
        other_b     = nearest + 4'd1;
        pair_first  = nearest - 4'd1;
        pair_second = nearest;
        combo_a     = A_POS_Z1;
        combo_b     = B_NEG_Z2;
      end
    end
  end

  // u·Kc as two partial products, one for each byte of Kc
  wire signed [KC_HALF_W:0] scale_low = {1'b0, a_scale_low_reg};
  wire signed [KC_HALF_W:0] scale_high = {1'b0, a_scale_high_reg};

  reg signed [UKH_W-1:0] l_u_low_reg;
  reg signed [UKH_W-1:0] l_u_high_reg;
  reg [SHIFT_W-1:0] l_shift_reg;
  reg [INDEX_W-1:0] l_nearest_reg;
  reg [INDEX_W-1:0] l_other_a_reg;
  reg [INDEX_W-1:0] l_other_b_reg;
  reg [INDEX_W-1:0] l_pair_first_reg;
  reg [INDEX_W-1:0] l_pair_second_reg;
  reg [1:0] l_combo_a_reg;
  reg [1:0] l_combo_b_reg;
  reg l_valid_a_reg;
  reg l_valid_b_reg;
  reg [1:0] l_format_reg;
  reg l_use_next_reg;
  reg signed [U_W-1:0] l_u_reg;
  reg l_known_reg;
  reg l_known_bit_reg;

  always @(posedge clk) begin
    l_u_low_reg       <= a_u_reg * scale_low;
    l_u_high_reg      <= a_u_reg * scale_high;
    l_shift_reg       <= a_shift_reg;
    l_nearest_reg     <= nearest;
    l_other_a_reg     <= other_a;
    l_other_b_reg     <= other_b;
    l_pair_first_reg  <= pair_first;
    l_pair_second_reg <= pair_second;
    l_combo_a_reg     <= combo_a;
    l_combo_b_reg     <= combo_b;
    l_valid_a_reg     <= valid_a;
    l_valid_b_reg     <= valid_b;
    l_format_reg      <= a_format_reg;
    l_use_next_reg    <= a_use_next_reg;
    l_u_reg           <= a_u_reg;
    l_known_reg       <= a_known_reg;
    l_known_bit_reg   <= a_known_bit_reg;
  end

  // ==========================================================================
  // Stage W: level offsets, u·Kc and the midpoint products
  // ==========================================================================
  wire [LEVEL_N*LEVEL_W-1:0] levels = LEVEL_TABLE[l_format_reg*LEVEL_N*LEVEL_W+:LEVEL_N*LEVEL_W];
  wire signed [LEVEL_W-1:0] nearest_level = levels[l_nearest_reg*LEVEL_W+:LEVEL_W];
  wire signed [LEVEL_W-1:0] other_a_level = levels[l_other_a_reg*LEVEL_W+:LEVEL_W];
  wire signed [LEVEL_W-1:0] other_b_level = levels[l_other_b_reg*LEVEL_W+:LEVEL_W];
  wire signed [DELTA_W-1:0] delta_a = l_valid_a_reg ? other_a_level - nearest_level : $signed(
      {DELTA_W{1'b0}}
  );
  wire signed [DELTA_W-1:0] delta_b = l_valid_b_reg ? other_b_level - nearest_level : $signed(
      {DELTA_W{1'b0}}
  );

  wire signed [UK_W-1:0] u_low_wide = {{(UK_W - UKH_W) {l_u_low_reg[UKH_W-1]}}, l_u_low_reg};
  wire signed [UK_W-1:0] u_high_wide = {l_u_high_reg, {KC_HALF_W{1'b0}}};

  // A sixteenth, unused entry pads each record's half to a power of two.
  // use_next is the top bit of the index, not a select of the whole row,
  // which would load it with every bit of both records. The products reach
  // every lane unbuffered, so they only pass this select before a register.
  wire [32*MK_W-1:0] mk_rows = {{MK_W{1'b0}}, mk_next, {MK_W{1'b0}}, mk_head};
  wire [INDEX_W:0] mk_first_index = {l_use_next_reg, l_pair_first_reg};
  wire [INDEX_W:0] mk_second_index = {l_use_next_reg, l_pair_second_reg};

  reg signed [UK_W-1:0] w_u_scaled_reg;
  reg signed [MK_W-1:0] w_mk_first_reg;
  reg signed [MK_W-1:0] w_mk_second_reg;
  reg [SHIFT_W-1:0] w_shift_reg;
  reg [1:0] w_combo_a_reg;
  reg [1:0] w_combo_b_reg;
  reg w_valid_a_reg;
  reg w_valid_b_reg;
  reg signed [DELTA_W-1:0] w_delta_a_reg;
  reg signed [DELTA_W-1:0] w_delta_b_reg;
  reg signed [LEVEL_W-1:0] w_nearest_reg;
  reg signed [U_W-1:0] w_u_reg;
  reg w_known_reg;
  reg w_known_bit_reg;

  always @(posedge clk) begin
    w_u_scaled_reg  <= u_high_wide + u_low_wide;
    w_mk_first_reg  <= mk_rows[mk_first_index*MK_W+:MK_W];
    w_mk_second_reg <= mk_rows[mk_second_index*MK_W+:MK_W];
    w_shift_reg     <= l_shift_reg;
    w_combo_a_reg   <= l_combo_a_reg;
    w_combo_b_reg   <= l_combo_b_reg;
    w_valid_a_reg   <= l_valid_a_reg;
    w_valid_b_reg   <= l_valid_b_reg;
    w_delta_a_reg   <= delta_a;
    w_delta_b_reg   <= delta_b;
    w_nearest_reg   <= nearest_level;
    w_u_reg         <= l_u_reg;
    w_known_reg     <= l_known_reg;
    w_known_bit_reg <= l_known_bit_reg;
  end

  // ==========================================================================
  // Stage D: pair differences
  // ==========================================================================
  // u·Kc − Kj is shifted by hK after the subtraction, which equals shifting
  // both terms, and its low 16 bits are dropped, so each ratio is floored.
  wire signed [UK_W:0] u_scaled_wide = {w_u_scaled_reg[UK_W-1], w_u_scaled_reg};
  wire signed [UK_W:0] mk_first_wide = {
    {(UK_W + 1 - MK_W) {w_mk_first_reg[MK_W-1]}}, w_mk_first_reg
  };
  wire signed [UK_W:0] mk_second_wide = {
    {(UK_W + 1 - MK_W) {w_mk_second_reg[MK_W-1]}}, w_mk_second_reg
  };
  wire signed [UK_W:0] gap_first = u_scaled_wide - mk_first_wide;
  wire signed [UK_W:0] gap_second = u_scaled_wide - mk_second_wide;

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DIFF_W-1:0] diff_first = {{SHIFT_MAX{gap_first[UK_W]}}, gap_first} <<< w_shift_reg;
  wire signed [DIFF_W-1:0] diff_second = {{SHIFT_MAX{gap_second[UK_W]}}, gap_second} <<< w_shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [RATIO_W-1:0] d_ratio_first_reg;
  reg signed [RATIO_W-1:0] d_ratio_second_reg;
  reg [1:0] d_combo_a_reg;
  reg [1:0] d_combo_b_reg;
  reg d_valid_a_reg;
  reg d_valid_b_reg;
  reg signed [DELTA_W-1:0] d_delta_a_reg;
  reg signed [DELTA_W-1:0] d_delta_b_reg;
  reg signed [LEVEL_W-1:0] d_nearest_reg;
  reg signed [U_W-1:0] d_u_reg;
  reg d_known_reg;
  reg d_known_bit_reg;

  always @(posedge clk) begin
    d_ratio_first_reg  <= diff_first[DIFF_W-1:16];
    d_ratio_second_reg <= diff_second[DIFF_W-1:16];
    d_combo_a_reg      <= w_combo_a_reg;
    d_combo_b_reg      <= w_combo_b_reg;
    d_valid_a_reg      <= w_valid_a_reg;
    d_valid_b_reg      <= w_valid_b_reg;
    d_delta_a_reg      <= w_delta_a_reg;
    d_delta_b_reg      <= w_delta_b_reg;
    d_nearest_reg      <= w_nearest_reg;
    d_u_reg            <= w_u_reg;
    d_known_reg        <= w_known_reg;
    d_known_bit_reg    <= w_known_bit_reg;
  end

  // ==========================================================================
  // Stage Z: limited ratios and weight indices
  // ==========================================================================
  // A ratio is limited to 17 bits, which leaves every clamped weight index
  // as it is. The limit is written in conditional expressions, not in a
  // function with branches, because coverage points in such a function keep
  // the instances of this module from sharing their model code.
  wire signed [Z_W-1:0] ratio_first = (d_ratio_first_reg > RATIO_HIGH) ? RATIO_HIGH[Z_W-1:0] :
      (d_ratio_first_reg < RATIO_LOW) ? RATIO_LOW[Z_W-1:0] : d_ratio_first_reg[Z_W-1:0];
  wire signed [Z_W-1:0] ratio_second = (d_ratio_second_reg > RATIO_HIGH) ? RATIO_HIGH[Z_W-1:0] :
      (d_ratio_second_reg < RATIO_LOW) ? RATIO_LOW[Z_W-1:0] : d_ratio_second_reg[Z_W-1:0];
  wire signed [T_W-1:0] first_wide_z = {ratio_first[Z_W-1], ratio_first};
  wire signed [T_W-1:0] second_wide_z = {ratio_second[Z_W-1], ratio_second};

  reg signed [T_W-1:0] log_a;
  reg signed [T_W-1:0] log_b;

  always @* begin
    case (d_combo_a_reg)
      A_NEG_Z1: log_a = -first_wide_z;
      A_POS_Z2: log_a = second_wide_z;
      default:  log_a = first_wide_z;
    endcase
    case (d_combo_b_reg)
      B_NEG_SUM: log_b = -first_wide_z - second_wide_z;
      B_POS_SUM: log_b = first_wide_z + second_wide_z;
      default:   log_b = -second_wide_z;
    endcase
  end

  // Unused candidates take the last entry, whose weight is zero.
  localparam signed [T_W-1:0] INDEX_MAX = {{(T_W - WEIGHT_IDX_W) {1'b0}}, {WEIGHT_IDX_W{1'b1}}};

  reg [WEIGHT_IDX_W-1:0] index_a;
  reg [WEIGHT_IDX_W-1:0] index_b;

  always @* begin
    if (!d_valid_a_reg || (log_a > INDEX_MAX)) begin
      index_a = {WEIGHT_IDX_W{1'b1}};
    end else if (log_a[T_W-1]) begin
      index_a = {WEIGHT_IDX_W{1'b0}};
    end else begin
      index_a = log_a[WEIGHT_IDX_W-1:0];
    end

    if (!d_valid_b_reg || (log_b > INDEX_MAX)) begin
      index_b = {WEIGHT_IDX_W{1'b1}};
    end else if (log_b[T_W-1]) begin
      index_b = {WEIGHT_IDX_W{1'b0}};
    end else begin
      index_b = log_b[WEIGHT_IDX_W-1:0];
    end
  end

  reg [WEIGHT_IDX_W-1:0] z_index_a_reg;
  reg [WEIGHT_IDX_W-1:0] z_index_b_reg;
  reg signed [DELTA_W-1:0] z_delta_a_reg;
  reg signed [DELTA_W-1:0] z_delta_b_reg;
  reg signed [LEVEL_W-1:0] z_nearest_reg;
  reg signed [U_W-1:0] z_u_reg;
  reg z_known_reg;
  reg z_known_bit_reg;

  always @(posedge clk) begin
    z_index_a_reg   <= index_a;
    z_index_b_reg   <= index_b;
    z_delta_a_reg   <= d_delta_a_reg;
    z_delta_b_reg   <= d_delta_b_reg;
    z_nearest_reg   <= d_nearest_reg;
    z_u_reg         <= d_u_reg;
    z_known_reg     <= d_known_reg;
    z_known_bit_reg <= d_known_bit_reg;
  end

  // ==========================================================================
  // Stage E: weight lookup
  // ==========================================================================
  wire [WEIGHT_W-1:0] weight_a;
  wire [WEIGHT_W-1:0] weight_b;

  pkd_em_exp_rom u_weight_a (
      .index(z_index_a_reg),
      .value(weight_a)
  );

  pkd_em_exp_rom u_weight_b (
      .index(z_index_b_reg),
      .value(weight_b)
  );

  reg [WEIGHT_W-1:0] e_weight_a_reg;
  reg [WEIGHT_W-1:0] e_weight_b_reg;
  reg signed [DELTA_W-1:0] e_delta_a_reg;
  reg signed [DELTA_W-1:0] e_delta_b_reg;
  reg signed [LEVEL_W-1:0] e_nearest_reg;
  reg signed [U_W-1:0] e_u_reg;
  reg e_known_reg;
  reg e_known_bit_reg;

  always @(posedge clk) begin
    e_weight_a_reg  <= weight_a;
    e_weight_b_reg  <= weight_b;
    e_delta_a_reg   <= z_delta_a_reg;
    e_delta_b_reg   <= z_delta_b_reg;
    e_nearest_reg   <= z_nearest_reg;
    e_u_reg         <= z_u_reg;
    e_known_reg     <= z_known_reg;
    e_known_bit_reg <= z_known_bit_reg;
  end

  // ==========================================================================
  // Stage P: weighted offsets and normalizer index
  // ==========================================================================
  wire signed [WEIGHT_W:0] weight_a_signed = {1'b0, e_weight_a_reg};
  wire signed [WEIGHT_W:0] weight_b_signed = {1'b0, e_weight_b_reg};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WEIGHT_W:0] weight_total = {1'b0, e_weight_a_reg} + {1'b0, e_weight_b_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [WPROD_W-1:0] p_offset_a_reg;
  reg signed [WPROD_W-1:0] p_offset_b_reg;
  reg [INV_IDX_W-1:0] p_inv_index_reg;
  reg signed [LEVEL_W-1:0] p_nearest_reg;
  reg signed [U_W-1:0] p_u_reg;
  reg p_known_reg;
  reg p_known_bit_reg;

  always @(posedge clk) begin
    p_offset_a_reg  <= e_delta_a_reg * weight_a_signed;
    p_offset_b_reg  <= e_delta_b_reg * weight_b_signed;
    p_inv_index_reg <= weight_total[WEIGHT_W:7];
    p_nearest_reg   <= e_nearest_reg;
    p_u_reg         <= e_u_reg;
    p_known_reg     <= e_known_reg;
    p_known_bit_reg <= e_known_bit_reg;
  end

  // ==========================================================================
  // Stage S: offset sum and normalizer lookup
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [WPROD_W:0] offset_sum = {p_offset_a_reg[WPROD_W-1], p_offset_a_reg}
                                     + {p_offset_b_reg[WPROD_W-1], p_offset_b_reg}
                                     + {{(WPROD_W - 11) {1'b0}}, 12'h800};
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [WPROD_W-12:0] offset_eighths = offset_sum[WPROD_W:12];
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [U_W-1:0] s_offset_reg;
  reg [INV_W-1:0] s_inv_reg;
  reg signed [LEVEL_W-1:0] s_nearest_reg;
  reg signed [U_W-1:0] s_u_reg;
  reg s_known_reg;
  reg s_known_bit_reg;

  always @(posedge clk) begin
    s_offset_reg    <= offset_eighths[U_W-1:0];
    s_inv_reg       <= INV_TABLE[p_inv_index_reg*INV_W+:INV_W];
    s_nearest_reg   <= p_nearest_reg;
    s_u_reg         <= p_u_reg;
    s_known_reg     <= p_known_reg;
    s_known_bit_reg <= p_known_bit_reg;
  end

  // ==========================================================================
  // Stage X: soft symbol
  // ==========================================================================
  wire signed [INV_W:0] inv_signed = {1'b0, s_inv_reg};
  wire signed [U_W+INV_W:0] nearest_scaled = {
    {(U_W + INV_W + 1 - LEVEL_W - 18) {s_nearest_reg[LEVEL_W-1]}}, s_nearest_reg, 18'd0
  };
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [U_W+INV_W:0] soft_full = s_offset_reg * inv_signed + nearest_scaled + $signed(
      {{(U_W + INV_W - 14) {1'b0}}, 15'h4000}
  );
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [U_W:0] soft_value = soft_full[U_W+INV_W:INV_W];
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [U_W-1:0] x_xbar_reg;
  reg signed [U_W-1:0] x_u_reg;

  always @(posedge clk) begin
    if (s_known_reg) begin
      x_xbar_reg <= s_known_bit_reg ? KNOWN_HIGH : KNOWN_LOW;
    end else begin
      x_xbar_reg <= soft_value[U_W-1:0];
    end
    x_u_reg <= s_u_reg;
  end

  assign u_out = x_u_reg;
  assign xbar_out = x_xbar_reg;

endmodule
