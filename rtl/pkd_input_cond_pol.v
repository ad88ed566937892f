// ============================================================================
// pkd_input_cond_pol.v : conditioning datapath and estimates, one polarization
// ============================================================================
`include "pkd_defines.vh"

module pkd_input_cond_pol #(
    parameter SAMPLES     = 32,
    parameter QUEUE_DEPTH = 9,
    parameter INDEX_W     = 4
) (
    input  wire                              clk,
    input  wire                              aresetn,
    input  wire [ SAMPLES*`PKD_IN_CPX_W-1:0] s_data,
    input  wire                              enable_dc,
    input  wire                              enable_iq,
    input  wire                              enable_agc,
    input  wire [                       3:0] dc_shift,
    input  wire [                       3:0] iq_shift,
    input  wire [                       3:0] agc_shift,
    input  wire [                      19:0] target_square,
    input  wire [                       2:0] gear_next,
    input  wire                              stat_push,
    input  wire [               INDEX_W-1:0] stat_index,
    input  wire                              update,
    output wire                              error_in_range,
    output wire                              error_lost,
    output wire [SAMPLES*`PKD_SMP_CPX_W-1:0] m_data
);

  // ==========================================================================
  // Widths and constants
  // ==========================================================================
  localparam LOG2_SAMPLES = $clog2(SAMPLES);
  localparam GROUP_SAMPLES = 8;
  localparam GROUPS = (SAMPLES + GROUP_SAMPLES - 1) / GROUP_SAMPLES;
  localparam COPY_SAMPLES = 2;
  localparam COPIES = (SAMPLES + COPY_SAMPLES - 1) / COPY_SAMPLES;

  localparam IN_W = `PKD_IN_W;
  localparam OUT_W = `PKD_SMP_W;
  localparam U_W = 13;
  localparam V_W = 15;
  localparam SCALED_W = 16;
  localparam SQUARE_W = 19;

  localparam DC_W = 24;
  localparam DC_APP_W = 12;
  localparam COEF_W = 24;
  localparam COEF_APP_W = 16;
  localparam GAIN_W = 27;
  localparam GAIN_APP_W = 15;
  localparam SCALED_I_W = GAIN_APP_W + U_W + 1 - 15;
  localparam LEAK_W = U_W + COEF_APP_W;

  localparam RAW_SUM_W = IN_W + LOG2_SAMPLES;
  localparam MOMENT_W = SQUARE_W + LOG2_SAMPLES;
  localparam ERROR_W = 21 + LOG2_SAMPLES;
  localparam STAT_W = 2 * RAW_SUM_W + 2 * ERROR_W + MOMENT_W + 2;

  localparam COEF_STEP_W = MOMENT_W + 9 - LOG2_SAMPLES;
  localparam COEF_SUM_W = COEF_STEP_W + 1;
  localparam GAIN_STEP_W = ERROR_W + 10 - LOG2_SAMPLES;
  localparam GAIN_SUM_W = GAIN_STEP_W + 1;
  localparam SHIFT_W = 5;
  localparam AVERAGE_W = ERROR_W + 7;
  localparam AVERAGE_SHIFT = 6;
  localparam RANGE_SHIFT = 4;
  localparam LOSS_SHIFT = 5;

  localparam signed [SCALED_W-1:0] OUT_MAX = 511;
  localparam signed [SCALED_W-1:0] OUT_MIN = -511;
  localparam signed [COEF_SUM_W-1:0] COEF_MAX = (1 <<< (COEF_W - 1)) - 1;
  localparam signed [COEF_SUM_W-1:0] COEF_MIN = -(1 <<< (COEF_W - 1));
  localparam signed [GAIN_SUM_W-1:0] GAIN_SUM_MAX = (1 <<< GAIN_W) - 1;
  localparam [GAIN_W-1:0] GAIN_MAX = {GAIN_W{1'b1}};
  localparam [GAIN_W-1:0] GAIN_ONE = {1'b0, 1'b0, 1'b0, 1'b1, {(GAIN_W - 4) {1'b0}}};

  // Fields of a queued statistics word
  localparam RAW_I_LSB = 0;
  localparam RAW_Q_LSB = RAW_I_LSB + RAW_SUM_W;
  localparam ERROR_I_LSB = RAW_Q_LSB + RAW_SUM_W;
  localparam ERROR_Q_LSB = ERROR_I_LSB + ERROR_W;
  localparam CROSS_LSB = ERROR_Q_LSB + ERROR_W;
  localparam OVER_I_BIT = CROSS_LSB + MOMENT_W;
  localparam OVER_Q_BIT = OVER_I_BIT + 1;

  // ==========================================================================
  // Estimates
  // ==========================================================================
  reg signed [DC_W-1:0] dc_i_reg;
  reg signed [DC_W-1:0] dc_q_reg;
  reg signed [COEF_W-1:0] coef_reg;
  reg [GAIN_W-1:0] gain_i_reg;
  reg [GAIN_W-1:0] gain_q_reg;

  reg signed [DC_W-1:0] dc_i_next;
  reg signed [DC_W-1:0] dc_q_next;
  reg signed [COEF_W-1:0] coef_next;
  reg [GAIN_W-1:0] gain_i_next;
  reg [GAIN_W-1:0] gain_q_next;

  // Applied values, rounded or cut from the registers
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DC_W-1:0] dc_i_round = dc_i_reg + 24'sd2048;
  wire signed [DC_W-1:0] dc_q_round = dc_q_reg + 24'sd2048;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [DC_APP_W-1:0] dc_i_app = dc_i_round[DC_W-1:DC_W-DC_APP_W];
  wire signed [DC_APP_W-1:0] dc_q_app = dc_q_round[DC_W-1:DC_W-DC_APP_W];
  wire signed [COEF_APP_W-1:0] coef_app = coef_reg[COEF_W-1:COEF_W-COEF_APP_W];
  wire [GAIN_APP_W-1:0] gain_i_app = gain_i_reg[GAIN_W-1:GAIN_W-GAIN_APP_W];
  wire [GAIN_APP_W-1:0] gain_q_app = gain_q_reg[GAIN_W-1:GAIN_W-GAIN_APP_W];

  // ==========================================================================
  // Estimate snapshots travelling with the beat
  // ==========================================================================
  // The copies that feed the multipliers are kept apart, one for every
  // COPY_SAMPLES samples, so that a snapshot bit drives only a few partial
  // product rows. The gains fan out in two stages, first to one copy per
  // GROUP_SAMPLES samples and then to the multiplier copies.
  (* keep *) reg signed [COEF_APP_W-1:0] coef_1_reg[0:COPIES-1];
  reg [GAIN_APP_W-1:0] gain_i_1_reg;
  reg [GAIN_APP_W-1:0] gain_q_1_reg;
  (* keep *) reg [GAIN_APP_W-1:0] gain_i_2_reg[0:GROUPS-1];
  (* keep *) reg [GAIN_APP_W-1:0] gain_q_2_reg[0:GROUPS-1];
  (* keep *) reg [GAIN_APP_W-1:0] gain_i_3_reg[0:COPIES-1];
  (* keep *) reg [GAIN_APP_W-1:0] gain_q_3_reg[0:COPIES-1];

  integer group;
  integer copy;

  always @(posedge clk) begin
    gain_i_1_reg <= gain_i_app;
    gain_q_1_reg <= gain_q_app;
    for (group = 0; group < GROUPS; group = group + 1) begin
      gain_i_2_reg[group] <= gain_i_1_reg;
      gain_q_2_reg[group] <= gain_q_1_reg;
    end
    for (copy = 0; copy < COPIES; copy = copy + 1) begin
      coef_1_reg[copy]   <= coef_app;
      gain_i_3_reg[copy] <= gain_i_2_reg[copy*COPY_SAMPLES/GROUP_SAMPLES];
      gain_q_3_reg[copy] <= gain_q_2_reg[copy*COPY_SAMPLES/GROUP_SAMPLES];
    end
  end

  // ==========================================================================
  // Shift controls
  // ==========================================================================
  // Each shifter of the estimate updates has its own kept copy, so that the
  // shift bits reach the adders without a wide fan-out. The copies make the
  // shifts take effect one cycle after the ports change. Each copy holds the
  // port value plus the gear after this cycle's update, so the next update
  // steps at the new gear whatever the gap between beats.
  localparam SHIFT_DC_I_LOSS = 0;
  localparam SHIFT_DC_I_GAIN = 1;
  localparam SHIFT_DC_Q_LOSS = 2;
  localparam SHIFT_DC_Q_GAIN = 3;
  localparam DC_SHIFTS = 4;

  wire [SHIFT_W-1:0] dc_geared = {1'b0, dc_shift} + {2'b00, gear_next};
  wire [SHIFT_W-1:0] iq_geared = {1'b0, iq_shift} + {2'b00, gear_next};
  wire [SHIFT_W-1:0] agc_geared = {1'b0, agc_shift} + {2'b00, gear_next};

  (* keep *) reg [SHIFT_W-1:0] dc_shift_reg[0:DC_SHIFTS-1];
  (* keep *) reg [SHIFT_W-1:0] iq_shift_reg;
  (* keep *) reg [SHIFT_W-1:0] agc_i_shift_reg;
  (* keep *) reg [SHIFT_W-1:0] agc_q_shift_reg;

  integer shift_copy;

  always @(posedge clk) begin
    if (!aresetn) begin
      for (shift_copy = 0; shift_copy < DC_SHIFTS; shift_copy = shift_copy + 1) begin
        dc_shift_reg[shift_copy] <= {SHIFT_W{1'b0}};
      end
      iq_shift_reg    <= {SHIFT_W{1'b0}};
      agc_i_shift_reg <= {SHIFT_W{1'b0}};
      agc_q_shift_reg <= {SHIFT_W{1'b0}};
    end else begin
      for (shift_copy = 0; shift_copy < DC_SHIFTS; shift_copy = shift_copy + 1) begin
        dc_shift_reg[shift_copy] <= dc_geared;
      end
      iq_shift_reg    <= iq_geared;
      agc_i_shift_reg <= agc_geared;
      agc_q_shift_reg <= agc_geared;
    end
  end

  // ==========================================================================
  // Per-sample correction and moments
  // ==========================================================================
  wire [SAMPLES*IN_W-1:0] raw_i_flat;
  wire [SAMPLES*IN_W-1:0] raw_q_flat;
  wire [SAMPLES*SQUARE_W-1:0] power_i_flat;
  wire [SAMPLES*SQUARE_W-1:0] power_q_flat;
  wire [SAMPLES*SQUARE_W-1:0] cross_flat;

  genvar sample;

  generate
    for (sample = 0; sample < SAMPLES; sample = sample + 1) begin : g_sample
      wire signed [IN_W-1:0] x_i = s_data[sample*`PKD_IN_CPX_W+:IN_W];
      wire signed [IN_W-1:0] x_q = s_data[sample*`PKD_IN_CPX_W+IN_W+:IN_W];

      // DC removal
      wire signed [ U_W-1:0] u_i_next = $signed({x_i[IN_W-1], x_i, 4'b0000}) - dc_i_app;
      wire signed [ U_W-1:0] u_q_next = $signed({x_q[IN_W-1], x_q, 4'b0000}) - dc_q_app;
      reg signed  [ U_W-1:0] u_i_reg;
      reg signed  [ U_W-1:0] u_q_reg;

      always @(posedge clk) begin
        u_i_reg <= u_i_next;
        u_q_reg <= u_q_next;
      end

      // Leak product
      wire signed [LEAK_W-1:0] leak_full = coef_1_reg[sample/COPY_SAMPLES] * u_i_reg;
      // The bits below the binary point are rounded away.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [LEAK_W-1:0] leak_round = leak_full + 29'sd8192;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [V_W-1:0] leak_next = leak_round[LEAK_W-1:14];
      reg signed [V_W-1:0] leak_reg;
      reg signed [U_W-1:0] u_i_2_reg;
      reg signed [U_W-1:0] u_q_2_reg;

      always @(posedge clk) begin
        leak_reg  <= leak_next;
        u_i_2_reg <= u_i_reg;
        u_q_2_reg <= u_q_reg;
      end

      // Orthogonalization
      wire signed [V_W-1:0] u_q_wide = {{(V_W - U_W) {u_q_2_reg[U_W-1]}}, u_q_2_reg};
      wire signed [V_W-1:0] v_q_next = u_q_wide - leak_reg;
      reg signed [U_W-1:0] u_i_3_reg;
      reg signed [V_W-1:0] v_q_reg;

      always @(posedge clk) begin
        u_i_3_reg <= u_i_2_reg;
        v_q_reg   <= v_q_next;
      end

      // Scaling
      wire signed [GAIN_APP_W+U_W:0] scaled_i_full = $signed({1'b0, gain_i_3_reg[sample/COPY_SAMPLES]}) * u_i_3_reg;
      wire signed [GAIN_APP_W+V_W:0] scaled_q_full = $signed({1'b0, gain_q_3_reg[sample/COPY_SAMPLES]}) * v_q_reg;
      // The bits below the binary point are rounded away.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [GAIN_APP_W+U_W:0] scaled_i_round = scaled_i_full + 29'sd16384;
      wire signed [GAIN_APP_W+V_W:0] scaled_q_round = scaled_q_full + 31'sd16384;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [SCALED_I_W-1:0] scaled_i_short = scaled_i_round[GAIN_APP_W+U_W:15];
      wire signed [SCALED_W-1:0] scaled_i_next = {
        {(SCALED_W - SCALED_I_W) {scaled_i_short[SCALED_I_W-1]}}, scaled_i_short
      };
      wire signed [SCALED_W-1:0] scaled_q_next = scaled_q_round[GAIN_APP_W+V_W:15];
      reg signed [SCALED_W-1:0] scaled_i_reg;
      reg signed [SCALED_W-1:0] scaled_q_reg;

      always @(posedge clk) begin
        scaled_i_reg <= scaled_i_next;
        scaled_q_reg <= scaled_q_next;
      end

      // Saturation
      // Only the low ten bits remain after the limit.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [SCALED_W-1:0] y_i_wide = (scaled_i_reg > OUT_MAX) ? OUT_MAX :
                                            (scaled_i_reg < OUT_MIN) ? OUT_MIN :
                                            scaled_i_reg;
      wire signed [SCALED_W-1:0] y_q_wide = (scaled_q_reg > OUT_MAX) ? OUT_MAX :
                                            (scaled_q_reg < OUT_MIN) ? OUT_MIN :
                                            scaled_q_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [OUT_W-1:0] y_i_next = y_i_wide[OUT_W-1:0];
      wire signed [OUT_W-1:0] y_q_next = y_q_wide[OUT_W-1:0];
      reg signed [OUT_W-1:0] y_i_reg;
      reg signed [OUT_W-1:0] y_q_reg;

      always @(posedge clk) begin
        y_i_reg <= y_i_next;
        y_q_reg <= y_q_next;
      end

      // Second moments
      // The products are taken from y ahead of its register, so the moments
      // reach stage 5 together with y and the update delay stays at D.
      // Bit 19 of each product repeats bit 18 because |y| is at most 511.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [ 2*OUT_W-1:0] power_i_full = y_i_next * y_i_next;
      wire signed [ 2*OUT_W-1:0] power_q_full = y_q_next * y_q_next;
      wire signed [ 2*OUT_W-1:0] cross_full = y_i_next * y_q_next;
      /* verilator lint_on UNUSEDSIGNAL */
      reg signed  [SQUARE_W-1:0] power_i_reg;
      reg signed  [SQUARE_W-1:0] power_q_reg;
      reg signed  [SQUARE_W-1:0] cross_reg;

      always @(posedge clk) begin
        power_i_reg <= power_i_full[SQUARE_W-1:0];
        power_q_reg <= power_q_full[SQUARE_W-1:0];
        cross_reg   <= cross_full[SQUARE_W-1:0];
      end

      assign raw_i_flat[sample*IN_W+:IN_W] = x_i;
      assign raw_q_flat[sample*IN_W+:IN_W] = x_q;
      assign power_i_flat[sample*SQUARE_W+:SQUARE_W] = power_i_reg;
      assign power_q_flat[sample*SQUARE_W+:SQUARE_W] = power_q_reg;
      assign cross_flat[sample*SQUARE_W+:SQUARE_W] = cross_reg;
      assign m_data[sample*`PKD_SMP_CPX_W+:`PKD_SMP_CPX_W] = {y_q_reg, y_i_reg};
    end
  endgenerate

  // ==========================================================================
  // Beat sums
  // ==========================================================================
  wire signed [RAW_SUM_W-1:0] raw_i_sum;
  wire signed [RAW_SUM_W-1:0] raw_q_sum;
  wire signed [ MOMENT_W-1:0] power_i_sum;
  wire signed [ MOMENT_W-1:0] power_q_sum;
  wire signed [ MOMENT_W-1:0] cross_sum;

  pkd_input_cond_sum #(
      .COUNT(SAMPLES),
      .IN_W (IN_W)
  ) u_raw_i_sum (
      .clk    (clk),
      .in_data(raw_i_flat),
      .out_sum(raw_i_sum)
  );

  pkd_input_cond_sum #(
      .COUNT(SAMPLES),
      .IN_W (IN_W)
  ) u_raw_q_sum (
      .clk    (clk),
      .in_data(raw_q_flat),
      .out_sum(raw_q_sum)
  );

  pkd_input_cond_sum #(
      .COUNT(SAMPLES),
      .IN_W (SQUARE_W)
  ) u_power_i_sum (
      .clk    (clk),
      .in_data(power_i_flat),
      .out_sum(power_i_sum)
  );

  pkd_input_cond_sum #(
      .COUNT(SAMPLES),
      .IN_W (SQUARE_W)
  ) u_power_q_sum (
      .clk    (clk),
      .in_data(power_q_flat),
      .out_sum(power_q_sum)
  );

  pkd_input_cond_sum #(
      .COUNT(SAMPLES),
      .IN_W (SQUARE_W)
  ) u_cross_sum (
      .clk    (clk),
      .in_data(cross_flat),
      .out_sum(cross_sum)
  );

  // Raw sums leave their tree at stage TREE_STAGES and wait five stages for
  // the moments, which start at stage 5.
  localparam RAW_DELAY = 5;

  reg [2*RAW_SUM_W-1:0] raw_delay_reg[0:RAW_DELAY-1];

  integer delay_index;

  always @(posedge clk) begin
    raw_delay_reg[0] <= {raw_q_sum, raw_i_sum};
    for (delay_index = 1; delay_index < RAW_DELAY; delay_index = delay_index + 1) begin
      raw_delay_reg[delay_index] <= raw_delay_reg[delay_index-1];
    end
  end

  // Power errors against the target, formed before queueing to keep the
  // update to one add
  wire signed [ERROR_W-1:0] target_power = {1'b0, target_square, {LOG2_SAMPLES{1'b0}}};
  wire signed [ERROR_W-1:0] power_i_wide = {
    {(ERROR_W - MOMENT_W) {power_i_sum[MOMENT_W-1]}}, power_i_sum
  };
  wire signed [ERROR_W-1:0] power_q_wide = {
    {(ERROR_W - MOMENT_W) {power_q_sum[MOMENT_W-1]}}, power_q_sum
  };
  wire signed [ERROR_W-1:0] power_i_error = target_power - power_i_wide;
  wire signed [ERROR_W-1:0] power_q_error = target_power - power_q_wide;

  // Powers above twice the target, where the error average takes -N*T^2
  wire [ERROR_W:0] target_double = {target_power, 1'b0};
  wire power_i_over = ({1'b0, power_i_wide} > target_double);
  wire power_q_over = ({1'b0, power_q_wide} > target_double);

  wire [STAT_W-1:0] stat_word = {
    power_q_over, power_i_over, cross_sum, power_q_error, power_i_error, raw_delay_reg[RAW_DELAY-1]
  };

  // ==========================================================================
  // Statistics queue, head always in entry 0
  // ==========================================================================
  reg [STAT_W-1:0] queue_reg[0:QUEUE_DEPTH-1];
  reg [STAT_W-1:0] queue_next[0:QUEUE_DEPTH-1];

  integer entry;

  always @* begin
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      if (update && (entry < QUEUE_DEPTH - 1)) begin
        queue_next[entry] = queue_reg[entry+1];
      end else begin
        queue_next[entry] = queue_reg[entry];
      end
      if (stat_push && (stat_index == entry[INDEX_W-1:0])) begin
        queue_next[entry] = stat_word;
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      queue_reg[entry] <= queue_next[entry];
    end
  end

  wire [STAT_W-1:0] head = queue_reg[0];
  wire signed [RAW_SUM_W-1:0] head_raw_i = head[RAW_I_LSB+:RAW_SUM_W];
  wire signed [RAW_SUM_W-1:0] head_raw_q = head[RAW_Q_LSB+:RAW_SUM_W];
  wire signed [ERROR_W-1:0] gain_i_error = head[ERROR_I_LSB+:ERROR_W];
  wire signed [ERROR_W-1:0] gain_q_error = head[ERROR_Q_LSB+:ERROR_W];
  wire signed [MOMENT_W-1:0] head_cross = head[CROSS_LSB+:MOMENT_W];
  wire head_over_i = head[OVER_I_BIT];
  wire head_over_q = head[OVER_Q_BIT];

  // ==========================================================================
  // Estimate updates
  // ==========================================================================

  // DC leaky mean
  // Keep the two shifts apart. Shifting the difference of target and DC
  // instead rounds differently and can come out one lower.
  wire signed [DC_W-1:0] dc_i_target = {head_raw_i, {(DC_W - RAW_SUM_W) {1'b0}}};
  wire signed [DC_W-1:0] dc_q_target = {head_raw_q, {(DC_W - RAW_SUM_W) {1'b0}}};
  wire signed [DC_W-1:0] dc_i_gain = dc_i_target >>> dc_shift_reg[SHIFT_DC_I_GAIN];
  wire signed [DC_W-1:0] dc_q_gain = dc_q_target >>> dc_shift_reg[SHIFT_DC_Q_GAIN];
  wire signed [DC_W-1:0] dc_i_loss = dc_i_reg >>> dc_shift_reg[SHIFT_DC_I_LOSS];
  wire signed [DC_W-1:0] dc_q_loss = dc_q_reg >>> dc_shift_reg[SHIFT_DC_Q_LOSS];
  wire signed [DC_W-1:0] dc_i_sum = dc_i_reg - dc_i_loss + dc_i_gain;
  wire signed [DC_W-1:0] dc_q_sum = dc_q_reg - dc_q_loss + dc_q_gain;

  // I/Q phase coefficient
  wire signed [COEF_STEP_W-1:0] coef_error = {head_cross, {(9 - LOG2_SAMPLES) {1'b0}}};
  wire signed [COEF_STEP_W-1:0] coef_step = coef_error >>> iq_shift_reg;
  wire signed [COEF_SUM_W-1:0] coef_wide = {{(COEF_SUM_W - COEF_W) {coef_reg[COEF_W-1]}}, coef_reg};
  wire signed [COEF_SUM_W-1:0] coef_step_wide = {coef_step[COEF_STEP_W-1], coef_step};
  wire signed [COEF_SUM_W-1:0] coef_sum = coef_wide + coef_step_wide;
  // Only the low bits remain after the limit.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [COEF_SUM_W-1:0] coef_limited = (coef_sum > COEF_MAX) ? COEF_MAX :
                                              (coef_sum < COEF_MIN) ? COEF_MIN :
                                              coef_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [COEF_W-1:0] coef_clamped = coef_limited[COEF_W-1:0];

  // AGC gains
  wire signed [GAIN_STEP_W-1:0] gain_i_scaled = {gain_i_error, {(10 - LOG2_SAMPLES) {1'b0}}};
  wire signed [GAIN_STEP_W-1:0] gain_q_scaled = {gain_q_error, {(10 - LOG2_SAMPLES) {1'b0}}};
  wire signed [GAIN_STEP_W-1:0] gain_i_step = gain_i_scaled >>> agc_i_shift_reg;
  wire signed [GAIN_STEP_W-1:0] gain_q_step = gain_q_scaled >>> agc_q_shift_reg;
  wire signed [GAIN_SUM_W-1:0] gain_i_wide = {{(GAIN_SUM_W - GAIN_W) {1'b0}}, gain_i_reg};
  wire signed [GAIN_SUM_W-1:0] gain_q_wide = {{(GAIN_SUM_W - GAIN_W) {1'b0}}, gain_q_reg};
  wire signed [GAIN_SUM_W-1:0] gain_i_step_wide = {gain_i_step[GAIN_STEP_W-1], gain_i_step};
  wire signed [GAIN_SUM_W-1:0] gain_q_step_wide = {gain_q_step[GAIN_STEP_W-1], gain_q_step};
  wire signed [GAIN_SUM_W-1:0] gain_i_sum = gain_i_wide + gain_i_step_wide;
  wire signed [GAIN_SUM_W-1:0] gain_q_sum = gain_q_wide + gain_q_step_wide;
  wire [GAIN_W-1:0] gain_i_clamped = gain_i_sum[GAIN_SUM_W-1] ? {GAIN_W{1'b0}} :
                                     (gain_i_sum > GAIN_SUM_MAX) ? GAIN_MAX :
                                     gain_i_sum[GAIN_W-1:0];
  wire [GAIN_W-1:0] gain_q_clamped = gain_q_sum[GAIN_SUM_W-1] ? {GAIN_W{1'b0}} :
                                     (gain_q_sum > GAIN_SUM_MAX) ? GAIN_MAX :
                                     gain_q_sum[GAIN_W-1:0];

  // AGC error averages
  // The errors are limited below at -N*T^2, so an overdriven input leaves
  // the averages as fast as a missing one. The comparison is made on the
  // power before queueing, to keep it off the update path.
  reg signed [AVERAGE_W-1:0] average_i_reg;
  reg signed [AVERAGE_W-1:0] average_q_reg;
  reg signed [AVERAGE_W-1:0] average_i_next;
  reg signed [AVERAGE_W-1:0] average_q_next;

  // The limits are registered from the target, to keep the negations off
  // the update path.
  wire signed [AVERAGE_W-1:0] target_wide = {{(AVERAGE_W - ERROR_W) {1'b0}}, target_power};
  reg signed  [AVERAGE_W-1:0] error_floor_reg;
  reg signed  [AVERAGE_W-1:0] range_high_reg;
  reg signed  [AVERAGE_W-1:0] range_low_reg;
  reg signed  [AVERAGE_W-1:0] loss_high_reg;
  reg signed  [AVERAGE_W-1:0] loss_low_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      error_floor_reg <= {AVERAGE_W{1'b0}};
      range_high_reg  <= {AVERAGE_W{1'b0}};
      range_low_reg   <= {AVERAGE_W{1'b0}};
      loss_high_reg   <= {AVERAGE_W{1'b0}};
      loss_low_reg    <= {AVERAGE_W{1'b0}};
    end else begin
      error_floor_reg <= -target_wide;
      range_high_reg  <= target_wide <<< RANGE_SHIFT;
      range_low_reg   <= -(target_wide <<< RANGE_SHIFT);
      loss_high_reg   <= target_wide <<< LOSS_SHIFT;
      loss_low_reg    <= -(target_wide <<< LOSS_SHIFT);
    end
  end

  wire signed [AVERAGE_W-1:0] error_i_wide = {{(AVERAGE_W - ERROR_W) {gain_i_error[ERROR_W-1]}}, gain_i_error};
  wire signed [AVERAGE_W-1:0] error_q_wide = {{(AVERAGE_W - ERROR_W) {gain_q_error[ERROR_W-1]}}, gain_q_error};
  wire signed [AVERAGE_W-1:0] error_i_limited = head_over_i ? error_floor_reg : error_i_wide;
  wire signed [AVERAGE_W-1:0] error_q_limited = head_over_q ? error_floor_reg : error_q_wide;
  wire signed [AVERAGE_W-1:0] average_i_sum = average_i_reg - (average_i_reg >>> AVERAGE_SHIFT) + error_i_limited;
  wire signed [AVERAGE_W-1:0] average_q_sum = average_q_reg - (average_q_reg >>> AVERAGE_SHIFT) + error_q_limited;

  assign error_in_range = (average_i_reg <= range_high_reg) && (average_i_reg >= range_low_reg) &&
      (average_q_reg <= range_high_reg) && (average_q_reg >= range_low_reg);
  assign error_lost = (average_i_reg > loss_high_reg) || (average_i_reg < loss_low_reg) ||
      (average_q_reg > loss_high_reg) || (average_q_reg < loss_low_reg);

  always @* begin
    dc_i_next   = dc_i_reg;
    dc_q_next   = dc_q_reg;
    coef_next   = coef_reg;
    gain_i_next = gain_i_reg;
    gain_q_next = gain_q_reg;

    average_i_next = average_i_reg;
    average_q_next = average_q_reg;

    if (update) begin
      average_i_next = average_i_sum;
      average_q_next = average_q_sum;
      dc_i_next   = dc_i_sum;
      dc_q_next   = dc_q_sum;
      coef_next   = coef_clamped;
      gain_i_next = gain_i_clamped;
      gain_q_next = gain_q_clamped;
    end

    if (!enable_dc) begin
      dc_i_next = {DC_W{1'b0}};
      dc_q_next = {DC_W{1'b0}};
    end
    if (!enable_iq) begin
      coef_next = {COEF_W{1'b0}};
    end
    if (!enable_agc) begin
      gain_i_next    = GAIN_ONE;
      gain_q_next    = GAIN_ONE;
      average_i_next = {AVERAGE_W{1'b0}};
      average_q_next = {AVERAGE_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      dc_i_reg   <= {DC_W{1'b0}};
      dc_q_reg   <= {DC_W{1'b0}};
      coef_reg   <= {COEF_W{1'b0}};
      gain_i_reg <= GAIN_ONE;
      gain_q_reg <= GAIN_ONE;
      average_i_reg <= {AVERAGE_W{1'b0}};
      average_q_reg <= {AVERAGE_W{1'b0}};
    end else begin
      dc_i_reg   <= dc_i_next;
      dc_q_reg   <= dc_q_next;
      coef_reg   <= coef_next;
      gain_i_reg <= gain_i_next;
      gain_q_reg <= gain_q_next;
      average_i_reg <= average_i_next;
      average_q_reg <= average_q_next;
    end
  end

endmodule
