// ============================================================================
// pkd_eq_gradient.v : block gradient accumulators and tap steps
// ============================================================================
`include "pkd_defines.vh"

module pkd_eq_gradient (
    input  wire                            clk,
    input  wire                            aresetn,
    input  wire                            term_valid,
    input  wire [      `PKD_EQ_MODE_W-1:0] term_mode,
    input  wire [  `PKD_EQ_ERROR_BUS_W-1:0] term_error,
    input  wire [       `PKD_EQ_REG_W-1:0] term_regressor,
    input  wire [      `PKD_EQ_MODE_W-1:0] mode,
    input  wire                            clear,
    input  wire [     `PKD_EQ_BLOCK_W-1:0] block_length,
    input  wire [                     4:0] shift_cma,
    input  wire [                     4:0] shift_rde,
    input  wire [                     4:0] shift_dd,
    input  wire [                     4:0] track_shift,
    input  wire [                     7:0] settle_blocks,
    output wire                            delta_valid,
    output wire [4*`PKD_MAX_TAPS*2*`PKD_EQ_DELTA_W-1:0] delta
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam TAPS = `PKD_MAX_TAPS;
  localparam FILTERS = 4;
  localparam PARTS = 2 * FILTERS * TAPS;
  localparam ERROR_W = `PKD_EQ_ERROR_W;
  localparam REG_PART_W = `PKD_EQ_REG_PART_W;
  localparam MODE_W = `PKD_EQ_MODE_W;
  localparam BLOCK_W = `PKD_EQ_BLOCK_W;
  localparam PRODUCT_W = ERROR_W + REG_PART_W;
  localparam GRADIENT_W = PRODUCT_W + 1;
  localparam ACC_W = 34;
  localparam ROUNDED_W = ACC_W + 1;
  localparam DELTA_W = `PKD_EQ_DELTA_W;
  localparam FRAC_W = `PKD_EQ_TAP_FRAC_W;
  localparam VELOCITY_W = 24;

  localparam [MODE_W-1:0] MODE_CMA = `PKD_EQ_MODE_CMA;
  localparam [MODE_W-1:0] MODE_RDE = `PKD_EQ_MODE_RDE;
  localparam [MODE_W-1:0] MODE_DD = `PKD_EQ_MODE_DD;

  localparam signed [VELOCITY_W+3:0] VELOCITY_MAX = (1 << (VELOCITY_W - 1)) - 1;
  localparam signed [VELOCITY_W+3:0] VELOCITY_MIN = -(1 << (VELOCITY_W - 1));

  genvar out_pol;
  genvar in_pol;
  genvar tap;

  // --------------------------------------------------------------------------
  // Stage 1: partial products
  // --------------------------------------------------------------------------
  reg               product_valid_reg;
  reg [MODE_W-1:0]  product_mode_reg;
  reg               gradient_valid_reg;
  reg [MODE_W-1:0]  gradient_mode_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      product_valid_reg  <= 1'b0;
      gradient_valid_reg <= 1'b0;
    end else begin
      product_valid_reg  <= term_valid;
      gradient_valid_reg <= product_valid_reg;
    end
  end

  always @(posedge clk) begin
    product_mode_reg  <= term_mode;
    gradient_mode_reg <= product_mode_reg;
  end

  // Part index ((o * 2 + i) * TAPS + k) * 2 + {0 real, 1 imaginary}
  wire signed [GRADIENT_W-1:0] gradient[0:PARTS-1];

  generate
    for (out_pol = 0; out_pol < 2; out_pol = out_pol + 1) begin : g_out
      wire signed [ERROR_W-1:0] error_i = term_error[out_pol*2*ERROR_W+:ERROR_W];
      wire signed [ERROR_W-1:0] error_q = term_error[out_pol*2*ERROR_W+ERROR_W+:ERROR_W];

      for (in_pol = 0; in_pol < 2; in_pol = in_pol + 1) begin : g_in
        for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
          localparam PART = ((out_pol * 2 + in_pol) * TAPS + tap) * 2;
          localparam SOURCE = (in_pol * TAPS + tap) * 2 * REG_PART_W;

          wire signed [REG_PART_W-1:0] reg_i = term_regressor[SOURCE+:REG_PART_W];
          wire signed [REG_PART_W-1:0] reg_q = term_regressor[SOURCE+REG_PART_W+:REG_PART_W];

          reg signed [PRODUCT_W-1:0] ii_reg;
          reg signed [PRODUCT_W-1:0] qq_reg;
          reg signed [PRODUCT_W-1:0] qi_reg;
          reg signed [PRODUCT_W-1:0] iq_reg;
          reg signed [GRADIENT_W-1:0] re_reg;
          reg signed [GRADIENT_W-1:0] im_reg;

          always @(posedge clk) begin
            ii_reg <= error_i * reg_i;
            qq_reg <= error_q * reg_q;
            qi_reg <= error_q * reg_i;
            iq_reg <= error_i * reg_q;
          end

          // Stage 2: e * conj(r)
          always @(posedge clk) begin
            re_reg <= $signed({ii_reg[PRODUCT_W-1], ii_reg}) + $signed({qq_reg[PRODUCT_W-1], qq_reg});
            im_reg <= $signed({qi_reg[PRODUCT_W-1], qi_reg}) - $signed({iq_reg[PRODUCT_W-1], iq_reg});
          end

          assign gradient[PART]   = re_reg;
          assign gradient[PART+1] = im_reg;
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Stage 3: accumulators and block count
  // --------------------------------------------------------------------------
  wire              add;
  wire              block_done;
  wire              final_valid;
  reg  [MODE_W-1:0] final_mode_reg;

  pkd_eq_block_count #(
      .COUNT_W(BLOCK_W)
  ) u_count (
      .clk        (clk),
      .aresetn    (aresetn),
      .clear      (clear),
      .term_valid (gradient_valid_reg),
      .term_mode  (gradient_mode_reg),
      .mode       (mode),
      .last_count (block_length),
      .add        (add),
      .block_done (block_done),
      .final_valid(final_valid)
  );

  always @(posedge clk) begin
    final_mode_reg <= mode;
  end

  reg signed [ACC_W-1:0] acc_reg  [0:PARTS-1];
  reg signed [ACC_W-1:0] final_reg[0:PARTS-1];

  genvar part;

  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_acc
      wire signed [ACC_W-1:0] sum = acc_reg[part] +
          {{(ACC_W - GRADIENT_W) {gradient[part][GRADIENT_W-1]}}, gradient[part]};

      always @(posedge clk) begin
        if (!aresetn || clear || block_done) begin
          acc_reg[part] <= {ACC_W{1'b0}};
        end else if (add) begin
          acc_reg[part] <= sum;
        end
      end

      always @(posedge clk) begin
        if (block_done) begin
          final_reg[part] <= sum;
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Step shifts of the completing block
  // --------------------------------------------------------------------------
  // DD blocks since the last clear, saturating
  localparam SETTLE_W = 12;

  reg  [SETTLE_W-1:0] settle_count_reg;
  wire                settle_due = final_valid && (final_mode_reg == MODE_DD);

  // The shift is chosen in the cycle of the block's last term, so a block
  // that completed in the cycle before is counted here as well.
  wire [SETTLE_W:0] settle_blocks_before = {1'b0, settle_count_reg} + {{SETTLE_W{1'b0}}, settle_due};
  wire settling = settle_blocks_before < {1'b0, settle_blocks, 4'd0};
  wire [4:0] shift_settle = (shift_dd > 5'd2) ? shift_dd - 5'd2 : 5'd0;

  always @(posedge clk) begin
    if (!aresetn || clear) begin
      settle_count_reg <= {SETTLE_W{1'b0}};
    end else if (settle_due && (settle_count_reg != {SETTLE_W{1'b1}})) begin
      settle_count_reg <= settle_count_reg + 1'b1;
    end
  end

  reg [4:0] shift_next;

  always @* begin
    case (mode)
      MODE_CMA: shift_next = shift_cma;
      MODE_RDE: shift_next = shift_rde;
      default:  shift_next = settling ? shift_settle : shift_dd;
    endcase
  end

  reg [4:0] shift_reg;
  reg [4:0] track_shift_reg;
  reg       tracking_reg;

  always @(posedge clk) begin
    if (block_done) begin
      shift_reg       <= shift_next;
      track_shift_reg <= track_shift;
      tracking_reg    <= (mode == MODE_DD) && (track_shift != 5'd0);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4: rounded steps
  // --------------------------------------------------------------------------
  // floor((A + 2^(S-1)) / 2^S) is formed as floor((floor(2A / 2^S) + 1) / 2),
  // which also gives A for S = 0 and needs no rounding constant before the
  // variable shift. The step is in units of 2^-FRAC_W of a tap LSB, the unit
  // of the velocity, so ν is V itself.
  localparam DOUBLE_W = ROUNDED_W + 1;
  localparam FINE_W = DOUBLE_W + FRAC_W;

  // The additions take the shifted sums at widths beyond which every value
  // saturates the step or the velocity, so the results are those of the full
  // widths and the carry chains stay short. The step adds the low bits of
  // its sum as they are and saturates on the range test afterwards, which
  // keeps the test off its carry chain. The velocity sum is clamped first.
  localparam STEP_SUM_W = DELTA_W + 3;
  localparam TRACK_CLAMP_W = VELOCITY_W + 4;

  localparam signed [STEP_SUM_W:0] STEP_ONE = 1;
  localparam signed [TRACK_CLAMP_W:0] TRACK_ONE = 1;
  localparam signed [STEP_SUM_W-1:0] DELTA_MAX = (1 << (DELTA_W - 1)) - 1;
  localparam signed [STEP_SUM_W-1:0] DELTA_MIN = -(1 << (DELTA_W - 1));
  localparam [TRACK_CLAMP_W-1:0] TRACK_CLAMP_MAX = {1'b0, {(TRACK_CLAMP_W - 1) {1'b1}}};
  localparam [TRACK_CLAMP_W-1:0] TRACK_CLAMP_MIN = {1'b1, {(TRACK_CLAMP_W - 1) {1'b0}}};

  reg delta_valid_reg;
  reg [DELTA_W-1:0] delta_reg[0:PARTS-1];
  reg signed [VELOCITY_W-1:0] velocity_reg[0:PARTS-1];

  always @(posedge clk) begin
    if (!aresetn || clear) begin
      delta_valid_reg <= 1'b0;
    end else begin
      delta_valid_reg <= final_valid;
    end
  end

  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_delta
      wire signed [DOUBLE_W-1:0] block_double = $signed({final_reg[part][ACC_W-1], final_reg[part], 1'b0});
      wire signed [FINE_W-1:0] block_fine = $signed({block_double, {FRAC_W{1'b0}}});
      wire signed [FINE_W-1:0] shifted = block_fine >>> shift_reg;
      wire signed [DOUBLE_W-1:0] track_shifted = block_double >>> track_shift_reg;
      wire signed [VELOCITY_W-1:0] nu = tracking_reg ? velocity_reg[part] : {VELOCITY_W{1'b0}};

      // Range tests and clamps
      wire step_high = !shifted[FINE_W-1] && (|shifted[FINE_W-2:STEP_SUM_W-1]);
      wire step_low = shifted[FINE_W-1] && !(&shifted[FINE_W-2:STEP_SUM_W-1]);
      wire track_high = !track_shifted[DOUBLE_W-1] && (|track_shifted[DOUBLE_W-2:TRACK_CLAMP_W-1]);
      wire track_low = track_shifted[DOUBLE_W-1] && !(&track_shifted[DOUBLE_W-2:TRACK_CLAMP_W-1]);
      wire [TRACK_CLAMP_W-1:0] track_clamped = track_high ? TRACK_CLAMP_MAX :
          track_low ? TRACK_CLAMP_MIN : track_shifted[TRACK_CLAMP_W-1:0];

      // Halving the sum with 2ν adds ν to the rounded step.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [STEP_SUM_W:0] step_double =
          $signed({shifted[STEP_SUM_W-1], shifted[STEP_SUM_W-1:0]}) + STEP_ONE +
          $signed({{(STEP_SUM_W - VELOCITY_W) {nu[VELOCITY_W-1]}}, nu, 1'b0});
      wire signed [TRACK_CLAMP_W:0] velocity_double =
          $signed({track_clamped[TRACK_CLAMP_W-1], track_clamped}) + TRACK_ONE +
          $signed({{(TRACK_CLAMP_W - VELOCITY_W) {velocity_reg[part][VELOCITY_W-1]}}, velocity_reg[part], 1'b0});
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [STEP_SUM_W-1:0] step = step_double[STEP_SUM_W:1];
      wire signed [TRACK_CLAMP_W-1:0] velocity_sum = velocity_double[TRACK_CLAMP_W:1];
      wire step_max = step_high || (!step_low && (step > DELTA_MAX));
      wire step_min = step_low || (!step_high && (step < DELTA_MIN));

      always @(posedge clk) begin
        if (step_max) begin
          delta_reg[part] <= DELTA_MAX[DELTA_W-1:0];
        end else if (step_min) begin
          delta_reg[part] <= DELTA_MIN[DELTA_W-1:0];
        end else begin
          delta_reg[part] <= step[DELTA_W-1:0];
        end
      end

      always @(posedge clk) begin
        if (!aresetn || clear) begin
          velocity_reg[part] <= {VELOCITY_W{1'b0}};
        end else if (final_valid && (final_mode_reg == MODE_DD)) begin
          if (!tracking_reg) begin
            velocity_reg[part] <= {VELOCITY_W{1'b0}};
          end else if (velocity_sum > VELOCITY_MAX) begin
            velocity_reg[part] <= VELOCITY_MAX[VELOCITY_W-1:0];
          end else if (velocity_sum < VELOCITY_MIN) begin
            velocity_reg[part] <= VELOCITY_MIN[VELOCITY_W-1:0];
          end else begin
            velocity_reg[part] <= velocity_sum[VELOCITY_W-1:0];
          end
        end
      end

      assign delta[part*DELTA_W+:DELTA_W] = delta_reg[part];
    end
  endgenerate

  assign delta_valid = delta_valid_reg;

endmodule
