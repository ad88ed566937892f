// ============================================================================
// pkd_em_iter.v : one EM iteration of one polarization
// ============================================================================
`include "pkd_defines.vh"

module pkd_em_iter #(
    parameter INDEX = 1,
    parameter MK_W  = 30
) (
    input  wire                      clk,
    input  wire [               1:0] s_iter,
    input  wire [               1:0] s_format,
    input  wire [               1:0] s_cand,
    input  wire [  `PKD_PHASE_W-1:0] s_theta,
    input  wire [  `PKD_PHASE_W-1:0] s_mu,
    input  wire [`PKD_SYM_CPX_W-1:0] s_symbol,
    input  wire                      s_known,
    input  wire [               1:0] s_known_code,
    input  wire [              19:0] s_scale,
    input  wire                      s_use_next,
    // due 14 cycles after the other inputs, passed on 18 cycles later
    input  wire [              17:0] s_var,
    input  wire [              14:0] s_var_turn,
    input  wire [       15*MK_W-1:0] mk_head,
    input  wire [       15*MK_W-1:0] mk_next,
    output wire [               1:0] m_iter,
    output wire [               1:0] m_format,
    output wire [               1:0] m_cand,
    output wire [  `PKD_PHASE_W-1:0] m_theta,
    output wire [  `PKD_PHASE_W-1:0] m_mu,
    output wire [`PKD_SYM_CPX_W-1:0] m_symbol,
    output wire                      m_known,
    output wire [               1:0] m_known_code,
    output wire [              19:0] m_scale,
    output wire                      m_use_next,
    output wire [              17:0] m_var,
    output wire [              14:0] m_var_turn
);

  // ==========================================================================
  // Widths and stages
  // ==========================================================================
  localparam PHASE_W = `PKD_PHASE_W;
  localparam SYM_W = `PKD_SYM_W;
  localparam ROT_W = SYM_W + 1;
  localparam TABLE_W = 19;
  localparam MAG_W = 15;
  localparam PROD_W = ROT_W + MAG_W + 1;
  localparam U_W = 16;
  localparam CROSS_W = 2 * U_W + 1;
  localparam DEN_W = 31;
  localparam NUM_W = 38;
  localparam EA_W = 3;
  localparam SHIFT_W = 5;
  localparam RECIP_W = 20;
  localparam MANT_W = RECIP_W - SHIFT_W;
  localparam STEP_W = 33;

  // Context travels beside the arithmetic, tapped where each stage needs it.
  localparam STAGES = 18;
  localparam TAP_SOFT = 1;
  localparam TAP_STEP = 13;
  localparam TAP_UPDATE = 16;

  localparam CTX_W = 2 + 2 + 2 + PHASE_W + PHASE_W + `PKD_SYM_CPX_W + 1 + 2 + 20 + 1 + PHASE_W;

  localparam [1:0] QUAD_0 = 2'd0;
  localparam [1:0] QUAD_1 = 2'd1;
  localparam [1:0] QUAD_2 = 2'd2;

  localparam integer ITER_INDEX_INT = INDEX;
  localparam [1:0] ITER_INDEX = ITER_INDEX_INT[1:0];

  // ==========================================================================
  // Context pipeline
  // ==========================================================================
  wire [PHASE_W-1:0] offset_from_mean = s_theta - s_mu;

  wire [CTX_W-1:0] ctx_in = {
    s_iter,
    s_format,
    s_cand,
    s_theta,
    s_mu,
    s_symbol,
    s_known,
    s_known_code,
    s_scale,
    s_use_next,
    offset_from_mean
  };

  reg [CTX_W-1:0] ctx_reg[0:STAGES-1];
  integer stage;

  always @(posedge clk) begin
    ctx_reg[0] <= ctx_in;
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      ctx_reg[stage] <= ctx_reg[stage-1];
    end
  end

  // Field offsets inside a context word, counted from the least significant bit.
  localparam OFS_OFFSET = 0;
  localparam OFS_USE_NEXT = OFS_OFFSET + PHASE_W;
  localparam OFS_SCALE = OFS_USE_NEXT + 1;
  localparam OFS_KNOWN_CODE = OFS_SCALE + 20;
  localparam OFS_KNOWN = OFS_KNOWN_CODE + 2;
  localparam OFS_SYMBOL = OFS_KNOWN + 1;
  localparam OFS_MU = OFS_SYMBOL + `PKD_SYM_CPX_W;
  localparam OFS_THETA = OFS_MU + PHASE_W;
  localparam OFS_CAND = OFS_THETA + PHASE_W;
  localparam OFS_FORMAT = OFS_CAND + 2;
  localparam OFS_ITER = OFS_FORMAT + 2;

  // Each tap reads only the fields of its own stage.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CTX_W-1:0] ctx_soft = ctx_reg[TAP_SOFT];
  wire [CTX_W-1:0] ctx_step = ctx_reg[TAP_STEP];
  wire [CTX_W-1:0] ctx_update = ctx_reg[TAP_UPDATE];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CTX_W-1:0] ctx_out = ctx_reg[STAGES-1];

  // ==========================================================================
  // Stage T: table lookup and quarter turn
  // ==========================================================================
  wire [1:0] quadrant = s_theta[PHASE_W-1-:2];
  wire [9:0] table_index = s_theta[13:4];

  wire [TABLE_W-1:0] sin_entry;
  wire [TABLE_W-1:0] cos_entry;

  pkd_sincos_rom u_sin_rom (
      .index(table_index),
      .value(sin_entry)
  );

  pkd_sincos_rom u_cos_rom (
      .index(~table_index),
      .value(cos_entry)
  );

  // Same rounding and clamp as pkd_sincos at OUT_W = 16, folded into the table.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TABLE_W-1:0] sin_rounded = sin_entry + 19'd4;
  wire [TABLE_W-1:0] cos_rounded = cos_entry + 19'd4;
  wire [3:0] theta_below_index = s_theta[3:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MAG_W-1:0] sin_mag = sin_rounded[TABLE_W-1] ? {MAG_W{1'b1}} : sin_rounded[3+:MAG_W];
  wire [MAG_W-1:0] cos_mag = cos_rounded[TABLE_W-1] ? {MAG_W{1'b1}} : cos_rounded[3+:MAG_W];

  wire signed [SYM_W-1:0] sym_i = s_symbol[SYM_W-1:0];
  wire signed [SYM_W-1:0] sym_q = s_symbol[2*SYM_W-1:SYM_W];
  wire signed [ROT_W-1:0] wide_i = {sym_i[SYM_W-1], sym_i};
  wire signed [ROT_W-1:0] wide_q = {sym_q[SYM_W-1], sym_q};

  reg signed [ROT_W-1:0] turned_i;
  reg signed [ROT_W-1:0] turned_q;

  // y·(−j)^q, exact
  always @* begin
    case (quadrant)
      QUAD_0: begin
        turned_i = wide_i;
        turned_q = wide_q;
      end
      QUAD_1: begin
        turned_i = wide_q;
        turned_q = -wide_i;
      end
      QUAD_2: begin
        turned_i = -wide_i;
        turned_q = -wide_q;
      end
      default: begin
        turned_i = -wide_q;
        turned_q = wide_i;
      end
    endcase
  end

  reg [MAG_W-1:0] t_sin_reg;
  reg [MAG_W-1:0] t_cos_reg;
  reg signed [ROT_W-1:0] t_turned_i_reg;
  reg signed [ROT_W-1:0] t_turned_q_reg;

  always @(posedge clk) begin
    t_sin_reg      <= sin_mag;
    t_cos_reg      <= cos_mag;
    t_turned_i_reg <= turned_i;
    t_turned_q_reg <= turned_q;
  end

  // ==========================================================================
  // Stage M: derotation products
  // ==========================================================================
  wire signed [MAG_W:0] sin_signed = {1'b0, t_sin_reg};
  wire signed [MAG_W:0] cos_signed = {1'b0, t_cos_reg};

  reg signed [PROD_W-1:0] m_i_cos_reg;
  reg signed [PROD_W-1:0] m_q_sin_reg;
  reg signed [PROD_W-1:0] m_q_cos_reg;
  reg signed [PROD_W-1:0] m_i_sin_reg;

  always @(posedge clk) begin
    m_i_cos_reg <= t_turned_i_reg * cos_signed;
    m_q_sin_reg <= t_turned_q_reg * sin_signed;
    m_q_cos_reg <= t_turned_q_reg * cos_signed;
    m_i_sin_reg <= t_turned_i_reg * sin_signed;
  end

  // ==========================================================================
  // Soft symbols, stages A to X
  // ==========================================================================
  wire signed [U_W-1:0] u_i;
  wire signed [U_W-1:0] u_q;
  wire signed [U_W-1:0] xbar_i;
  wire signed [U_W-1:0] xbar_q;

  pkd_em_soft #(
      .PROD_W  (PROD_W),
      .MK_W    (MK_W),
      .SUBTRACT(0)
  ) u_soft_i (
      .clk        (clk),
      .prod_first (m_i_cos_reg),
      .prod_second(m_q_sin_reg),
      .format     (ctx_soft[OFS_FORMAT+:2]),
      .cand       (ctx_soft[OFS_CAND+:2]),
      .scale      (ctx_soft[OFS_SCALE+:20]),
      .use_next   (ctx_soft[OFS_USE_NEXT]),
      .known      (ctx_soft[OFS_KNOWN]),
      .known_bit  (ctx_soft[OFS_KNOWN_CODE]),
      .mk_head    (mk_head),
      .mk_next    (mk_next),
      .u_out      (u_i),
      .xbar_out   (xbar_i)
  );

  pkd_em_soft #(
      .PROD_W  (PROD_W),
      .MK_W    (MK_W),
      .SUBTRACT(1)
  ) u_soft_q (
      .clk        (clk),
      .prod_first (m_q_cos_reg),
      .prod_second(m_i_sin_reg),
      .format     (ctx_soft[OFS_FORMAT+:2]),
      .cand       (ctx_soft[OFS_CAND+:2]),
      .scale      (ctx_soft[OFS_SCALE+:20]),
      .use_next   (ctx_soft[OFS_USE_NEXT]),
      .known      (ctx_soft[OFS_KNOWN]),
      .known_bit  (ctx_soft[OFS_KNOWN_CODE+1]),
      .mk_head    (mk_head),
      .mk_next    (mk_next),
      .u_out      (u_q),
      .xbar_out   (xbar_q)
  );

  // ==========================================================================
  // Stage N1: partial products of u·conj(x̄)
  // ==========================================================================
  // Each product is formed as two partial products, one for each byte of x̄,
  // and summed in the next stage.
  localparam HALF_W = 8;
  localparam LOW_PROD_W = U_W + HALF_W + 1;
  localparam HIGH_PROD_W = U_W + HALF_W;

  wire signed [HALF_W:0] xbar_i_low = {1'b0, xbar_i[HALF_W-1:0]};
  wire signed [HALF_W-1:0] xbar_i_high = xbar_i[U_W-1:HALF_W];
  wire signed [HALF_W:0] xbar_q_low = {1'b0, xbar_q[HALF_W-1:0]};
  wire signed [HALF_W-1:0] xbar_q_high = xbar_q[U_W-1:HALF_W];

  reg signed [LOW_PROD_W-1:0] n1_ii_low_reg;
  reg signed [LOW_PROD_W-1:0] n1_qq_low_reg;
  reg signed [LOW_PROD_W-1:0] n1_qi_low_reg;
  reg signed [LOW_PROD_W-1:0] n1_iq_low_reg;
  reg signed [HIGH_PROD_W-1:0] n1_ii_high_reg;
  reg signed [HIGH_PROD_W-1:0] n1_qq_high_reg;
  reg signed [HIGH_PROD_W-1:0] n1_qi_high_reg;
  reg signed [HIGH_PROD_W-1:0] n1_iq_high_reg;

  always @(posedge clk) begin
    n1_ii_low_reg  <= u_i * xbar_i_low;
    n1_qq_low_reg  <= u_q * xbar_q_low;
    n1_qi_low_reg  <= u_q * xbar_i_low;
    n1_iq_low_reg  <= u_i * xbar_q_low;
    n1_ii_high_reg <= u_i * xbar_i_high;
    n1_qq_high_reg <= u_q * xbar_q_high;
    n1_qi_high_reg <= u_q * xbar_i_high;
    n1_iq_high_reg <= u_i * xbar_q_high;
  end

  // ==========================================================================
  // Stage N2: products of u·conj(x̄)
  // ==========================================================================
  function signed [2*U_W-1:0] product_sum;
    input signed [HIGH_PROD_W-1:0] high;
    input signed [LOW_PROD_W-1:0] low;
    begin
      product_sum = {high, {HALF_W{1'b0}}} + {{(2 * U_W - LOW_PROD_W) {low[LOW_PROD_W-1]}}, low};
    end
  endfunction

  reg signed [2*U_W-1:0] n2_ii_reg;
  reg signed [2*U_W-1:0] n2_qq_reg;
  reg signed [2*U_W-1:0] n2_qi_reg;
  reg signed [2*U_W-1:0] n2_iq_reg;

  always @(posedge clk) begin
    n2_ii_reg <= product_sum(n1_ii_high_reg, n1_ii_low_reg);
    n2_qq_reg <= product_sum(n1_qq_high_reg, n1_qq_low_reg);
    n2_qi_reg <= product_sum(n1_qi_high_reg, n1_qi_low_reg);
    n2_iq_reg <= product_sum(n1_iq_high_reg, n1_iq_low_reg);
  end

  // ==========================================================================
  // Stage N3: r and s
  // ==========================================================================
  wire signed [CROSS_W-1:0] round_12 = {{(CROSS_W - 12) {1'b0}}, 12'h800};
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CROSS_W-1:0] cross_re = {n2_ii_reg[2*U_W-1], n2_ii_reg}
                                     + {n2_qq_reg[2*U_W-1], n2_qq_reg} + round_12;
  wire signed [CROSS_W-1:0] cross_im = {n2_qi_reg[2*U_W-1], n2_qi_reg}
                                     - {n2_iq_reg[2*U_W-1], n2_iq_reg} + round_12;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [CROSS_W-13:0] re_scaled = cross_re[CROSS_W-1:12];
  wire signed [CROSS_W-13:0] im_scaled = cross_im[CROSS_W-1:12];

  localparam signed [CROSS_W-13:0] SAT_HIGH = {
    {(CROSS_W - 12 - U_W) {1'b0}}, 1'b0, {(U_W - 1) {1'b1}}
  };
  localparam signed [CROSS_W-13:0] SAT_LOW = {
    {(CROSS_W - 12 - U_W) {1'b1}}, 1'b1, {(U_W - 1) {1'b0}}
  };

  reg signed [U_W-1:0] real_part;
  reg signed [U_W-1:0] imag_part;

  always @* begin
    if (re_scaled > SAT_HIGH) begin
      real_part = {1'b0, {(U_W - 1) {1'b1}}};
    end else if (re_scaled < SAT_LOW) begin
      real_part = {1'b1, {(U_W - 1) {1'b0}}};
    end else begin
      real_part = re_scaled[U_W-1:0];
    end

    if (im_scaled > SAT_HIGH) begin
      imag_part = {1'b0, {(U_W - 1) {1'b1}}};
    end else if (im_scaled < SAT_LOW) begin
      imag_part = {1'b1, {(U_W - 1) {1'b0}}};
    end else begin
      imag_part = im_scaled[U_W-1:0];
    end
  end

  reg [U_W-2:0] n3_real_pos_reg;
  reg signed [U_W-1:0] n3_imag_reg;

  always @(posedge clk) begin
    n3_real_pos_reg <= real_part[U_W-1] ? {(U_W - 1) {1'b0}} : real_part[U_W-2:0];
    n3_imag_reg     <= imag_part;
  end

  // ==========================================================================
  // Stage N4: partial products of the denominator and numerator
  // ==========================================================================
  // The variance terms arrive at this stage and wait for the next iteration.
  reg [32:0] var_reg[0:STAGES-1];

  always @(posedge clk) begin
    var_reg[0] <= {s_var, s_var_turn};
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      var_reg[stage] <= var_reg[stage-1];
    end
  end

  // an is am·2^(ea − 11). Dn is kept unshifted as
  // 2^(23 − ea) + am·r + 2^(11 − ea), which is Dn·2^(12 − ea) plus bits
  // below the reciprocal's table index, so pkd_recip reads the same mantissa.
  wire [14:0] step_var = s_var[14:0];
  wire [EA_W-1:0] step_shift = s_var[17:15];
  wire [14:0] step_var_turn = s_var_turn;
  wire signed [PHASE_W-1:0] step_offset = ctx_step[OFS_OFFSET+:PHASE_W];

  // Both products are formed as two partial products, one for each byte of
  // am and b, and summed in the next stage. The offset term of N is taken off
  // the low partial product of b·s before the shift by ea, which is exact
  // because its nine low bits are zero and ea is at most seven.
  localparam VAR_LOW_W = 8;
  localparam VAR_HIGH_W = 15 - VAR_LOW_W;
  localparam DEN_LOW_W = 25;
  localparam DEN_HIGH_W = VAR_HIGH_W + U_W - 1;
  localparam OFFSET_W = PHASE_W + 9;
  localparam TURN_LOW_W = OFFSET_W + 1;
  localparam TURN_HIGH_W = VAR_HIGH_W + U_W;

  wire [VAR_LOW_W-1:0] var_low = step_var[VAR_LOW_W-1:0];
  wire [VAR_HIGH_W-1:0] var_high = step_var[14:VAR_LOW_W];
  wire [DEN_LOW_W-1:0] den_bias = (25'h080_0800 >> step_shift);

  wire signed [VAR_LOW_W:0] turn_low = {1'b0, step_var_turn[VAR_LOW_W-1:0]};
  wire signed [VAR_HIGH_W:0] turn_high = {1'b0, step_var_turn[14:VAR_LOW_W]};
  wire signed [OFFSET_W-1:0] offset_scaled = $signed({step_offset, 9'd0}) >>> step_shift;

  reg [DEN_LOW_W-1:0] n4_den_low_reg;
  reg [DEN_HIGH_W-1:0] n4_den_high_reg;
  reg [EA_W-1:0] n4_shift_reg;
  reg signed [TURN_LOW_W-1:0] n4_turn_low_reg;
  reg signed [TURN_HIGH_W-1:0] n4_turn_high_reg;

  always @(posedge clk) begin
    n4_den_low_reg   <= var_low * n3_real_pos_reg + den_bias;
    n4_den_high_reg  <= var_high * n3_real_pos_reg;
    n4_shift_reg     <= step_shift;
    n4_turn_low_reg  <= turn_low * n3_imag_reg - offset_scaled;
    n4_turn_high_reg <= turn_high * n3_imag_reg;
  end

  // ==========================================================================
  // Stage N5: sums of the denominator and numerator
  // ==========================================================================
  wire [DEN_W-1:0] den_sum = {n4_den_high_reg, {VAR_LOW_W{1'b0}}}
                           + {{(DEN_W - DEN_LOW_W) {1'b0}}, n4_den_low_reg};

  wire signed [NUM_W-1:0] turn_high_wide = {
    {(NUM_W - TURN_HIGH_W - VAR_LOW_W) {n4_turn_high_reg[TURN_HIGH_W-1]}},
    n4_turn_high_reg,
    {VAR_LOW_W{1'b0}}
  };
  wire signed [NUM_W-1:0] turn_low_wide = {
    {(NUM_W - TURN_LOW_W) {n4_turn_low_reg[TURN_LOW_W-1]}}, n4_turn_low_reg
  };
  wire signed [NUM_W-1:0] numerator = (turn_high_wide + turn_low_wide) <<< n4_shift_reg;

  // ==========================================================================
  // Stages N5 and N6: reciprocal and numerator shift
  // ==========================================================================
  // The shift field of the result is not read, because the same shift is
  // found one stage earlier below.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RECIP_W-1:0] recip;
  /* verilator lint_on UNUSEDSIGNAL */

  pkd_recip #(
      .IN_W (DEN_W),
      .OUT_W(RECIP_W)
  ) u_recip (
      .clk      (clk),
      .in_value (den_sum),
      .out_recip(recip)
  );

  // Leading one found beside pkd_recip, so the shift of N can run in
  // parallel with its table read.
  reg [SHIFT_W-1:0] lead;
  integer bit_index;

  always @* begin
    lead = {SHIFT_W{1'b0}};
    for (bit_index = 1; bit_index < DEN_W; bit_index = bit_index + 1) begin
      if (den_sum[bit_index]) begin
        lead = bit_index[SHIFT_W-1:0];
      end
    end
  end

  reg [SHIFT_W-1:0] n5_shift_reg;
  reg signed [NUM_W-1:0] n5_num_reg;

  // e − 2, with e = lead − (12 − ea) the leading one of Dn itself
  always @(posedge clk) begin
    n5_shift_reg <= lead - 5'd14 + {2'b00, n4_shift_reg};
    n5_num_reg   <= numerator;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [NUM_W-1:0] num_shifted = n5_num_reg >>> n5_shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire num_fits = (num_shifted[NUM_W-1:U_W-1] == {(NUM_W - U_W + 1) {1'b0}})
                || (num_shifted[NUM_W-1:U_W-1] == {(NUM_W - U_W + 1) {1'b1}});

  reg signed [U_W-1:0] n6_num_reg;

  always @(posedge clk) begin
    if (num_fits) begin
      n6_num_reg <= num_shifted[U_W-1:0];
    end else begin
      n6_num_reg <= num_shifted[NUM_W-1] ? {1'b1, {(U_W - 1) {1'b0}}} : {1'b0, {(U_W - 1) {1'b1}}};
    end
  end

  // ==========================================================================
  // Stage N7: phase update
  // ==========================================================================
  wire [PHASE_W-1:0] update_theta = ctx_update[OFS_THETA+:PHASE_W];
  wire [1:0] update_iter = ctx_update[OFS_ITER+:2];
  wire update_enable = (update_iter >= ITER_INDEX);

  wire signed [MANT_W:0] mant_signed = {1'b0, recip[MANT_W-1:0]};
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [STEP_W-1:0] step_full = n6_num_reg * mant_signed + $signed(
      {2'b00, update_theta, 15'h4000}
  );
  /* verilator lint_on UNUSEDSIGNAL */

  reg [PHASE_W-1:0] n7_theta_reg;

  always @(posedge clk) begin
    n7_theta_reg <= update_enable ? step_full[15+:PHASE_W] : update_theta;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign m_iter       = ctx_out[OFS_ITER+:2];
  assign m_format     = ctx_out[OFS_FORMAT+:2];
  assign m_cand       = ctx_out[OFS_CAND+:2];
  assign m_theta      = n7_theta_reg;
  assign m_mu         = ctx_out[OFS_MU+:PHASE_W];
  assign m_symbol     = ctx_out[OFS_SYMBOL+:`PKD_SYM_CPX_W];
  assign m_known      = ctx_out[OFS_KNOWN];
  assign m_known_code = ctx_out[OFS_KNOWN_CODE+:2];
  assign m_scale      = ctx_out[OFS_SCALE+:20];
  assign m_use_next   = ctx_out[OFS_USE_NEXT];
  assign m_var        = var_reg[STAGES-1][32:15];
  assign m_var_turn   = var_reg[STAGES-1][14:0];

endmodule
