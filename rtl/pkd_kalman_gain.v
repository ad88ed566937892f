// ============================================================================
// pkd_kalman_gain.v : Kalman gain and prior coefficient engine
// ============================================================================
`include "pkd_defines.vh"

module pkd_kalman_gain (
    input  wire         clk,
    input  wire         aresetn,
    input  wire         start,
    input  wire         cancel,
    input  wire [  2:0] cfg_k,
    input  wire [  8:0] cfg_p,
    input  wire [ 17:0] cfg_recip_p,
    input  wire [ 23:0] cfg_pn_var,
    input  wire [ 23:0] n0,
    output wire         busy,
    output wire         done,
    output wire [111:0] set_fwd_gain,
    output wire [ 47:0] set_back_gain,
    output wire [  2:0] set_back_on,
    output wire [`PKD_COEF_W-1:0] set_coef,
    output wire [  2:0] set_k
);

  // ==========================================================================
  // Sizes and formats
  // ==========================================================================
  localparam K_MAX = 4;
  localparam FWD_GAINS = 2 * K_MAX - 1;
  localparam DIVS = 3 * K_MAX - 1;
  localparam DIV_BACK_BASE = FWD_GAINS;
  localparam NUM_W = 40;
  localparam DEN_W = 24;
  localparam VAL_W = 24;
  localparam S_W = 29;
  localparam Q_W = 29;
  localparam D_W = Q_W + 1;
  localparam GAIN_W = 16;
  localparam MUL_A_W = 30;
  localparam MUL_B_W = 24;
  localparam PROD_W = MUL_A_W + MUL_B_W;
  localparam LIMB_A_W = MUL_A_W / 2;
  localparam LIMB_B_W = MUL_B_W / 2;
  localparam PART_W = LIMB_A_W + LIMB_B_W;
  localparam MID_W = PART_W + 4;
  localparam T_W = 35;
  localparam U_W = 35;
  localparam SHIFT_W = 5;
  localparam RATIO_W = 16;
  localparam STEP_W = 4;
  localparam TABLE = 16;
  localparam [3:0] BACK_BASE_INDEX = DIV_BACK_BASE;
  localparam [VAL_W-1:0] VAL_MAX = {VAL_W{1'b1}};
  localparam [S_W-1:0] S_MAX = {S_W{1'b1}};
  localparam [Q_W-1:0] Q_MAX = {Q_W{1'b1}};
  localparam [VAL_W-1:0] ONE_U519 = 24'h080000;
  localparam [VAL_W-1:0] AB_START = 24'h800000;
  localparam [NUM_W-1:0] LLR_NUMER = 40'h08_0000_0000;
  localparam LLR_W = `PKD_REC_LLR_W;
  localparam V2_W = `PKD_REC_V2_W;
  localparam COEF_W = `PKD_COEF_W;
  localparam [LLR_W-1:0] LLR_MAX = {LLR_W{1'b1}};

  // ==========================================================================
  // States
  // ==========================================================================
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_DIV = 4'd1;
  localparam [3:0] ST_Q = 4'd2;
  localparam [3:0] ST_REC_MUL = 4'd3;
  localparam [3:0] ST_REC_ADD = 4'd4;
  localparam [3:0] ST_REC_NORM = 4'd5;
  localparam [3:0] ST_REC_GAIN = 4'd6;
  localparam [3:0] ST_WAIT = 4'd7;
  localparam [3:0] ST_J1 = 4'd8;
  localparam [3:0] ST_BWD_SQ = 4'd9;
  localparam [3:0] ST_BWD_VAR = 4'd10;
  localparam [3:0] ST_MAP = 4'd11;
  localparam [3:0] ST_DONE = 4'd12;
  localparam [3:0] ST_DRAIN = 4'd13;
  localparam [3:0] ST_BWD_PREP = 4'd14;
  localparam [3:0] ST_VK = 4'd15;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function [VAL_W-1:0] sat24;
    input [PROD_W-1:0] value;
    begin
      sat24 = (|value[PROD_W-1:VAL_W]) ? VAL_MAX : value[VAL_W-1:0];
    end
  endfunction

  function [LLR_W-1:0] sat_llr;
    input [PROD_W-1:0] value;
    begin
      sat_llr = (|value[PROD_W-1:LLR_W]) ? LLR_MAX : value[LLR_W-1:0];
    end
  endfunction

  function [S_W-1:0] sat_s;
    input [NUM_W-1:0] value;
    begin
      sat_s = (|value[NUM_W-1:S_W]) ? S_MAX : value[S_W-1:0];
    end
  endfunction

  function [Q_W-1:0] sat_q;
    input [PROD_W-1:0] value;
    begin
      sat_q = (|value[PROD_W-1:Q_W]) ? Q_MAX : value[Q_W-1:0];
    end
  endfunction

  // Only the low bits of the shift and the rounded bits of a sum are kept.
  /* verilator lint_off UNUSEDSIGNAL */

  // shift that brings a value of up to 35 bits below 2^width
  function [SHIFT_W-1:0] norm_shift;
    input [U_W-1:0] value;
    input integer width;
    integer bit_index;
    integer shift;
    begin
      shift = 0;
      for (bit_index = 0; bit_index < U_W; bit_index = bit_index + 1) begin
        if (value[bit_index] && bit_index >= width) begin
          shift = bit_index - width + 1;
        end
      end
      norm_shift = shift[SHIFT_W-1:0];
    end
  endfunction

  function [GAIN_W-1:0] round_gain;
    input [VAL_W-1:0] value;
    reg [VAL_W:0] rounded;
    begin
      rounded = {1'b0, value} + 25'd128;
      round_gain = rounded[VAL_W] ? {GAIN_W{1'b1}} : rounded[VAL_W-1:8];
    end
  endfunction

  function [VAL_W-1:0] to_u519;
    input [VAL_W-1:0] value;
    reg [VAL_W:0] rounded;
    begin
      rounded = {1'b0, value} + 25'd16;
      to_u519 = {4'd0, rounded[VAL_W:5]};
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg  [           3:0] state_reg;
  reg  [           3:0] state_next;
  reg  [           2:0] k_reg;
  reg  [           2:0] k_next;
  reg  [           8:0] p_reg;
  reg  [           8:0] p_next;
  reg  [          17:0] recip_p_reg;
  reg  [          17:0] recip_p_next;
  reg  [    STEP_W-1:0] step_reg;
  reg  [    STEP_W-1:0] step_next;
  reg  [     LLR_W-1:0] llr_reg;
  reg  [     LLR_W-1:0] llr_next;
  reg  [       S_W-1:0] s_reg;
  reg  [       S_W-1:0] s_next;
  reg  [       Q_W-1:0] q_reg;
  reg  [       Q_W-1:0] q_next;
  reg  [     VAL_W-1:0] a_reg;
  reg  [     VAL_W-1:0] a_next;
  reg  [     VAL_W-1:0] b_reg;
  reg  [     VAL_W-1:0] b_next;
  reg  [     VAL_W-1:0] a_prev_reg;
  reg  [     VAL_W-1:0] a_prev_next;
  reg  [       T_W-1:0] t_reg;
  reg  [       T_W-1:0] t_next;
  reg  [       U_W-1:0] u_reg;
  reg  [       U_W-1:0] u_next;
  reg  [     VAL_W-1:0] w_reg;
  reg  [     VAL_W-1:0] w_next;
  reg  [     VAL_W-1:0] x_reg;
  reg  [     VAL_W-1:0] x_next;
  reg  [       D_W-1:0] pred_reg;
  reg  [       D_W-1:0] pred_next;
  reg  [       D_W-1:0] d_reg;
  reg  [       D_W-1:0] d_next;
  reg  [     VAL_W-1:0] vk_reg;
  reg  [     VAL_W-1:0] vk_next;
  reg  [     VAL_W-1:0] j1_reg;
  reg  [     VAL_W-1:0] j1_next;
  reg  [         111:0] fwd_gain_reg;
  reg  [         111:0] fwd_gain_next;
  reg  [          47:0] back_gain_reg;
  reg  [          47:0] back_gain_next;
  reg  [           2:0] back_on_reg;
  reg  [           2:0] back_on_next;
  reg  [    COEF_W-1:0] coef_reg;
  reg  [    COEF_W-1:0] coef_next;
  reg                   done_reg;
  reg                   done_next;

  // ==========================================================================
  // Dividers
  // ==========================================================================
  reg  [      DIVS-1:0] div_start;
  reg  [NUM_W*DIVS-1:0] div_numer;
  reg  [DEN_W*DIVS-1:0] div_denom;
  wire [      DIVS-1:0] div_busy;
  // Dividers 0 and 1 start together, so the done of divider 0 covers both.
  // Later steps wait for every busy to fall.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      DIVS-1:0] div_done;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_W*DIVS-1:0] div_quot;
  wire [VAL_W*DIVS-1:0] div_ratio;

  genvar div_index;
  generate
    for (div_index = 0; div_index < DIVS; div_index = div_index + 1) begin : g_div
      pkd_seq_div #(
          .NUM_W(NUM_W),
          .DEN_W(DEN_W)
      ) u_div (
          .clk    (clk),
          .aresetn(aresetn),
          .start  (div_start[div_index]),
          .numer  (div_numer[div_index*NUM_W+:NUM_W]),
          .denom  (div_denom[div_index*DEN_W+:DEN_W]),
          .busy   (div_busy[div_index]),
          .done   (div_done[div_index]),
          .quot   (div_quot[div_index*NUM_W+:NUM_W])
      );

      assign div_ratio[div_index*VAL_W+:VAL_W] = sat24({14'd0, div_quot[div_index*NUM_W+:NUM_W]});
    end
  endgenerate

  // ==========================================================================
  // Multiplier, 30x24 from four 15x12 products
  // ==========================================================================
  reg                mul_issue;
  reg  [MUL_A_W-1:0] mul_a;
  reg  [MUL_B_W-1:0] mul_b;
  reg  [MUL_A_W-1:0] mul_a_reg;
  reg  [MUL_B_W-1:0] mul_b_reg;
  reg  [ PART_W-1:0] part_ll_reg;
  reg  [ PART_W-1:0] part_lh_reg;
  reg  [ PART_W-1:0] part_hl_reg;
  reg  [ PART_W-1:0] part_hh_reg;
  reg  [  MID_W-1:0] part_mid_reg;
  reg  [ PROD_W-1:0] part_outer_reg;
  reg  [ PROD_W-1:0] product_reg;
  reg  [    D_W-1:0] round_q24_reg;
  reg  [    Q_W-1:0] round_q_reg;
  reg  [  VAL_W-1:0] round_j1_reg;
  reg  [        4:0] mul_pipe_reg;
  wire               mul_done = mul_pipe_reg[4];

  always @(posedge clk) begin
    if (!aresetn) begin
      mul_pipe_reg <= 5'd0;
    end else begin
      mul_pipe_reg <= {mul_pipe_reg[3:0], mul_issue};
    end
  end

  // Rounded products drop their low bits on purpose.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] prod_rounded = product_reg + (54'd1 << 23);
  wire [   D_W-1:0] prod_q24 = prod_rounded[PROD_W-1:VAL_W];
  wire [PROD_W-1:0] q_rounded = product_reg + 54'd16;
  wire [   Q_W-1:0] q_value = sat_q({5'd0, q_rounded[PROD_W-1:5]});
  wire [PROD_W-1:0] j1_rounded = product_reg + (54'd1 << 20);
  wire [ VAL_W-1:0] j1_value = sat24({21'd0, j1_rounded[PROD_W-1:21]});
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (mul_issue) begin
      mul_a_reg <= mul_a;
      mul_b_reg <= mul_b;
    end

    part_ll_reg <= mul_a_reg[LIMB_A_W-1:0] * mul_b_reg[LIMB_B_W-1:0];
    part_lh_reg <= mul_a_reg[LIMB_A_W-1:0] * mul_b_reg[MUL_B_W-1:LIMB_B_W];
    part_hl_reg <= mul_a_reg[MUL_A_W-1:LIMB_A_W] * mul_b_reg[LIMB_B_W-1:0];
    part_hh_reg <= mul_a_reg[MUL_A_W-1:LIMB_A_W] * mul_b_reg[MUL_B_W-1:LIMB_B_W];

    // the high limb of a weighs 2^3 more than the high limb of b
    part_mid_reg <= {4'd0, part_lh_reg} + {1'b0, part_hl_reg, 3'd0};
    part_outer_reg <= {part_hh_reg, part_ll_reg};

    product_reg <= part_outer_reg + {{(PROD_W - MID_W - LIMB_B_W) {1'b0}}, part_mid_reg,
                                     {LIMB_B_W{1'b0}}};

    // roundings that the sequencer reads
    round_q24_reg <= prod_q24;
    round_q_reg <= q_value;
    round_j1_reg <= j1_value;
  end

  // ==========================================================================
  // Step values
  // ==========================================================================
  // step_reg holds the pilot index i of the recursion and of the backward pass
  wire [2:0] k_safe = (cfg_k == 3'd0) ? 3'd1 : (cfg_k > K_MAX) ? K_MAX[2:0] : cfg_k;
  wire [STEP_W-1:0] last_step = {k_reg, 1'b0};

  wire [T_W-1:0] q_times_b = product_reg[T_W+18:19];

  // Normalized operands are below 2^16 and rounded products lose their low
  // bits, so the upper and lower slices below are dropped on purpose.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] step_int = {28'd0, step_reg};
  wire [31:0] k_int = {29'd0, k_reg};
  wire [31:0] back_div = DIV_BACK_BASE + step_int - 32'd1 - k_int;
  wire [31:0] gain_div = step_int - 32'd2;

  wire [SHIFT_W-1:0] a_shift = norm_shift(u_reg, VAL_W);
  wire [U_W-1:0] a_shifted = t_reg >> a_shift;
  wire [U_W-1:0] b_shifted = u_reg >> a_shift;

  // ratio operands, numerator first
  wire [SHIFT_W-1:0] c_shift = norm_shift(t_reg, RATIO_W);
  wire [T_W-1:0] c_num_wide = {{(T_W - VAL_W) {1'b0}}, a_prev_reg} >> c_shift;
  wire [T_W-1:0] c_den_wide = t_reg >> c_shift;
  wire [RATIO_W-1:0] c_num = c_num_wide[RATIO_W-1:0];
  wire [RATIO_W-1:0] c_den = c_den_wide[RATIO_W-1:0];
  wire [SHIFT_W-1:0] g_shift = norm_shift({{(U_W - VAL_W) {1'b0}}, b_reg}, RATIO_W);
  wire [VAL_W-1:0] g_num_wide = a_reg >> g_shift;
  wire [VAL_W-1:0] g_den_wide = b_reg >> g_shift;
  wire [RATIO_W-1:0] g_num = g_num_wide[RATIO_W-1:0];
  wire [RATIO_W-1:0] g_den = g_den_wide[RATIO_W-1:0];

  // gain results by pilot index, padded to a power of two
  wire [VAL_W*TABLE-1:0] ratio_table = {{(VAL_W * (TABLE - DIVS)) {1'b0}}, div_ratio};

  reg [VAL_W-1:0] g24[0:TABLE-1];
  reg [VAL_W-1:0] c24[0:TABLE-1];
  integer index;
  reg [3:0] back_index;
  always @* begin
    back_index = 4'd0;
    for (index = 0; index < TABLE; index = index + 1) begin
      g24[index] = {VAL_W{1'b0}};
      c24[index] = {VAL_W{1'b0}};
    end
    for (index = 2; index <= 2 * K_MAX; index = index + 1) begin
      g24[index] = div_ratio[(index-2)*VAL_W+:VAL_W];
    end
    for (index = 1; index < 2 * K_MAX; index = index + 1) begin
      back_index = BACK_BASE_INDEX + index[3:0] - {1'b0, k_reg};
      if (index >= k_int && index < 2 * k_int) begin
        c24[index] = ratio_table[back_index*VAL_W+:VAL_W];
      end
    end
  end

  wire [VAL_W-1:0] j0 = c24[{1'b0, k_reg}];
  wire [VAL_W-1:0] v_k = (k_reg == 3'd1) ? ONE_U519 : to_u519(g24[{1'b0, k_reg}]);
  wire [VAL_W-1:0] v_step = to_u519(g24[step_reg]);
  wire [D_W-1:0] pred_step = {{(D_W - VAL_W) {1'b0}}, x_reg} + {1'b0, q_reg};
  wire [VAL_W-1:0] one_minus_j0 = (j0 == {VAL_W{1'b0}}) ? VAL_MAX : (~j0 + 1'b1);

  /* verilator lint_on UNUSEDSIGNAL */
  wire [Q_W+1:0] v2_sum = {{(Q_W + 2 - VAL_W) {1'b0}}, vk_reg} + {2'b00, q_reg} -
      {{(Q_W + 2 - VAL_W) {1'b0}}, w_reg};
  // V2 holds every q19 below 1024, so it needs no limit.
  wire [V2_W-1:0] v2_value = v2_sum[Q_W+1] ? {V2_W{1'b0}} : v2_sum[V2_W-1:0];
  wire [S_W:0] v1_rounded = {1'b0, s_reg} + 30'd16;
  wire [VAL_W-1:0] v1_value = v1_rounded[S_W] ? VAL_MAX : v1_rounded[S_W-1:5];

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  integer position;
  integer pilot_index;
  integer k_signed;
  reg [3:0] table_index;

  always @* begin
    position = 0;
    pilot_index = 0;
    k_signed = k_int;
    table_index = 4'd0;
    state_next = state_reg;
    k_next = k_reg;
    p_next = p_reg;
    recip_p_next = recip_p_reg;
    step_next = step_reg;
    llr_next = llr_reg;
    s_next = s_reg;
    q_next = q_reg;
    a_next = a_reg;
    b_next = b_reg;
    a_prev_next = a_prev_reg;
    t_next = t_reg;
    u_next = u_reg;
    w_next = w_reg;
    x_next = x_reg;
    pred_next = pred_reg;
    d_next = d_reg;
    vk_next = vk_reg;
    j1_next = j1_reg;
    fwd_gain_next = fwd_gain_reg;
    back_gain_next = back_gain_reg;
    back_on_next = back_on_reg;
    coef_next = coef_reg;
    done_next = 1'b0;
    div_start = {DIVS{1'b0}};
    div_numer = {(NUM_W * DIVS) {1'b0}};
    div_denom = {(DEN_W * DIVS) {1'b0}};
    mul_issue = 1'b0;
    mul_a = {MUL_A_W{1'b0}};
    mul_b = {MUL_B_W{1'b0}};

    case (state_reg)
      ST_IDLE: begin
        if (start && !cancel) begin
          k_next = k_safe;
          p_next = cfg_p;
          recip_p_next = cfg_recip_p;
          div_start[0] = 1'b1;
          div_numer[0+:NUM_W] = LLR_NUMER;
          div_denom[0+:DEN_W] = n0;
          div_start[1] = 1'b1;
          div_numer[NUM_W+:NUM_W] = {5'd0, cfg_pn_var, 11'd0};
          div_denom[DEN_W+:DEN_W] = n0;
          state_next = ST_DIV;
        end
      end

      // llr and s
      ST_DIV: begin
        if (div_done[0]) begin
          llr_next = sat_llr(({14'd0, div_quot[0+:NUM_W]} + 54'd1) >> 1);
          s_next = sat_s(div_quot[NUM_W+:NUM_W]);
          mul_issue = 1'b1;
          mul_a = {1'b0, sat_s(div_quot[NUM_W+:NUM_W])};
          mul_b = {15'd0, p_reg};
          state_next = ST_Q;
        end
      end

      // q = P * s
      ST_Q: begin
        if (mul_done) begin
          q_next = round_q_reg;
          a_next = AB_START;
          b_next = AB_START;
          step_next = 4'd2;
          mul_issue = 1'b1;
          mul_a = {1'b0, round_q_reg};
          mul_b = AB_START;
          state_next = ST_REC_MUL;
        end
      end

      // recursion a, b
      ST_REC_MUL: begin
        if (mul_done) begin
          t_next = {{(T_W - VAL_W) {1'b0}}, a_reg} + q_times_b;
          u_next = {{(U_W - VAL_W) {1'b0}}, a_reg} + q_times_b + {{(U_W - VAL_W) {1'b0}}, b_reg};
          state_next = ST_REC_ADD;
        end
      end

      ST_REC_ADD: begin
        a_prev_next = a_reg;
        a_next = a_shifted[VAL_W-1:0];
        b_next = b_shifted[VAL_W-1:0];
        state_next = ST_REC_NORM;
      end

      // backward gain of the previous pilot
      ST_REC_NORM: begin
        if (step_int - 32'd1 >= k_int) begin
          div_start[back_div] = 1'b1;
          div_numer[back_div*NUM_W+:NUM_W] = {c_num, 24'd0};
          div_denom[back_div*DEN_W+:DEN_W] = {8'd0, c_den};
        end
        state_next = ST_REC_GAIN;
      end

      // forward gain of this pilot
      ST_REC_GAIN: begin
        div_start[gain_div] = 1'b1;
        div_numer[gain_div*NUM_W+:NUM_W] = {g_num, 24'd0};
        div_denom[gain_div*DEN_W+:DEN_W] = {8'd0, g_den};
        if (step_reg == last_step) begin
          state_next = ST_WAIT;
        end else begin
          step_next = step_reg + 1'b1;
          mul_issue = 1'b1;
          mul_a = {1'b0, q_reg};
          mul_b = b_reg;
          state_next = ST_REC_MUL;
        end
      end

      ST_WAIT: begin
        if (div_busy == {DIVS{1'b0}}) begin
          mul_issue = 1'b1;
          mul_a = {6'd0, one_minus_j0};
          mul_b = {6'd0, recip_p_reg};
          state_next = ST_J1;
        end
      end

      ST_J1: begin
        if (mul_done) begin
          j1_next = round_j1_reg;
          w_next  = to_u519(g24[last_step]);
          if (k_reg == 3'd1) begin
            state_next = ST_VK;
          end else begin
            step_next  = last_step - 1'b1;
            state_next = ST_BWD_PREP;
          end
        end
      end

      // backward variance, first c = C^2 and then w
      ST_BWD_PREP: begin
        x_next = v_step;
        mul_issue = 1'b1;
        mul_a = {6'd0, c24[step_reg]};
        mul_b = c24[step_reg];
        state_next = ST_BWD_SQ;
      end

      // pred and d settle while the square is formed
      ST_BWD_SQ: begin
        pred_next = pred_step;
        d_next = (pred_reg > {6'd0, w_reg}) ? (pred_reg - {6'd0, w_reg}) : {D_W{1'b0}};
        if (mul_done) begin
          mul_issue = 1'b1;
          mul_a = d_reg;
          mul_b = round_q24_reg[VAL_W-1:0];
          state_next = ST_BWD_VAR;
        end
      end

      ST_BWD_VAR: begin
        if (mul_done) begin
          w_next = ({6'd0, x_reg} > round_q24_reg) ? (x_reg - round_q24_reg[VAL_W-1:0]) :
              {VAL_W{1'b0}};
          if (step_reg == {1'b0, k_reg} + 1'b1) begin
            state_next = ST_VK;
          end else begin
            step_next  = step_reg - 1'b1;
            state_next = ST_BWD_PREP;
          end
        end
      end

      ST_VK: begin
        vk_next = v_k;
        state_next = ST_MAP;
      end

      // gains by window position and record coefficients
      ST_MAP: begin
        for (position = 2; position <= 2 * K_MAX; position = position + 1) begin
          pilot_index = position - 2 * K_MAX + 2 * k_int;
          table_index = pilot_index[3:0];
          fwd_gain_next[(position-2)*GAIN_W+:GAIN_W] = (pilot_index >= 2) ?
              round_gain(g24[table_index]) : {GAIN_W{1'b0}};
        end
        for (position = K_MAX + 1; position < 2 * K_MAX; position = position + 1) begin
          pilot_index = position - 2 * K_MAX + 2 * k_int;
          table_index = pilot_index[3:0];
          back_on_next[position-K_MAX-1] = (pilot_index >= k_signed + 1);
          back_gain_next[(position-K_MAX-1)*GAIN_W+:GAIN_W] = (pilot_index >= k_signed + 1) ?
              round_gain(c24[table_index]) : {GAIN_W{1'b0}};
        end
        coef_next  = {llr_reg, v2_value, v1_value, vk_reg, j1_reg, j0};
        state_next = ST_DONE;
      end

      ST_DONE: begin
        done_next  = 1'b1;
        state_next = ST_IDLE;
      end

      ST_DRAIN: begin
        if (div_busy == {DIVS{1'b0}}) begin
          state_next = ST_IDLE;
        end
      end

      default: begin
        state_next = ST_IDLE;
      end
    endcase

    if (cancel && state_reg != ST_IDLE) begin
      state_next = ST_DRAIN;
      done_next  = 1'b0;
      mul_issue  = 1'b0;
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================
  always @(posedge clk) begin
    if (!aresetn) begin
      state_reg <= ST_IDLE;
      done_reg  <= 1'b0;
      k_reg     <= 3'd1;
      step_reg  <= {STEP_W{1'b0}};
    end else begin
      state_reg <= state_next;
      done_reg  <= done_next;
      k_reg     <= k_next;
      step_reg  <= step_next;
    end
  end

  always @(posedge clk) begin
    p_reg <= p_next;
    recip_p_reg <= recip_p_next;
    llr_reg <= llr_next;
    s_reg <= s_next;
    q_reg <= q_next;
    a_reg <= a_next;
    b_reg <= b_next;
    a_prev_reg <= a_prev_next;
    t_reg <= t_next;
    u_reg <= u_next;
    w_reg <= w_next;
    x_reg <= x_next;
    pred_reg <= pred_next;
    d_reg <= d_next;
    vk_reg <= vk_next;
    j1_reg <= j1_next;
    fwd_gain_reg <= fwd_gain_next;
    back_gain_reg <= back_gain_next;
    back_on_reg <= back_on_next;
    coef_reg <= coef_next;
  end

  assign busy = (state_reg != ST_IDLE);
  assign done = done_reg;
  assign set_fwd_gain = fwd_gain_reg;
  assign set_back_gain = back_gain_reg;
  assign set_back_on = back_on_reg;
  assign set_coef = coef_reg;
  assign set_k = k_reg;

endmodule
