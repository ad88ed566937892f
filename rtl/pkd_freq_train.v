// ============================================================================
// pkd_freq_train.v : frequency estimate from the training
// ============================================================================
`include "pkd_defines.vh"
`include "pkd_training.vh"

module pkd_freq_train #(
    parameter LANES = 16
) (
    input  wire                  clk,
    input  wire                  aresetn,
    input  wire                  enable,
    input  wire                  abort,
    input  wire                  s_valid,
    input  wire [  48*LANES-1:0] s_data,
    // Only the fields of the training are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`PKD_TAG_W-1:0] s_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [           7:0] s_version,
    output wire                  estimate_valid,
    output wire [          23:0] estimate,
    output wire [           7:0] estimate_version,
    output wire [`PKD_GEN_W-1:0] estimate_gen
);

  // ==========================================================================
  // Sizes and states
  // ==========================================================================
  localparam SYM_W = `PKD_SYM_W;
  localparam CPX_W = `PKD_SYM_CPX_W;
  localparam PHASE_W = `PKD_PHASE_W;
  localparam BEAT_W = `PKD_POLS * LANES * CPX_W;
  localparam TRAIN_LEN = `PKD_TRAIN_LEN;
  localparam INDEX_W = 6;
  localparam LANE_BITS = $clog2(LANES);
  localparam MIN_SYMBOLS = (LANES * 7) / 8;
  localparam TRAIN_BEATS = (TRAIN_LEN - 1 + MIN_SYMBOLS - 1) / MIN_SYMBOLS + 1;
  localparam BEAT_ADDR_W = $clog2(TRAIN_BEATS);
  localparam COUNT_SLOTS = 1 << BEAT_ADDR_W;
  localparam COUNT_W = 5;
  localparam TOTAL_W = 7;
  localparam U_W = SYM_W + 1;
  localparam PRODUCT_W = 2 * U_W;
  localparam PAIR_W = PRODUCT_W + 1;
  localparam Z_W = 34;
  localparam CORDIC_W = 14;
  localparam SHIFT_W = 5;
  localparam WEIGHT_W = 11;
  localparam RHO_W = PHASE_W + 1;
  localparam TERM_W = RHO_W + WEIGHT_W + 1;
  localparam R_W = 34;
  localparam R_DROP = 6;
  localparam SCALED_W = R_W - R_DROP;
  localparam FINAL_W = SCALED_W + 17;
  localparam FINAL_SHIFT = 18;
  localparam STEP_W = 24;
  localparam TRAIN_BITS = 2 * TRAIN_LEN;

  // 4/1365 = 256/87,360 in units of 2^-24
  localparam [16:0] SLOPE_SCALE = 17'd49164;

  localparam [TRAIN_BITS-1:0] TRAIN_X = `PKD_TRAIN_CODES_X;
  localparam [TRAIN_BITS-1:0] TRAIN_Y = `PKD_TRAIN_CODES_Y;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CAPTURE = 3'd1;
  localparam [2:0] ST_PASS1 = 3'd2;
  localparam [2:0] ST_COARSE = 3'd3;
  localparam [2:0] ST_PASS2 = 3'd4;
  localparam [2:0] ST_FINISH = 3'd5;

  genvar pol;

  function [COUNT_W-1:0] count_lanes;
    input [LANES-1:0] mask;
    integer lane;
    begin
      count_lanes = {COUNT_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        count_lanes = count_lanes + {{(COUNT_W - 1) {1'b0}}, mask[lane]};
      end
    end
  endfunction

  // Bit length of a nonnegative value
  function [SHIFT_W+1:0] bit_length;
    input [Z_W-1:0] value;
    integer position;
    begin
      bit_length = {(SHIFT_W + 2) {1'b0}};
      for (position = 0; position < Z_W; position = position + 1) begin
        if (value[position]) begin
          bit_length = position[SHIFT_W+1:0] + 1'b1;
        end
      end
    end
  endfunction

  // ==========================================================================
  // Control state
  // ==========================================================================
  reg [2:0] state_reg;
  reg [BEAT_ADDR_W-1:0] write_beat_reg;
  reg [TOTAL_W-1:0] total_reg;
  reg [LANE_BITS-1:0] first_lane_reg;
  reg [`PKD_GEN_W-1:0] gen_reg;
  reg [7:0] version_reg;
  reg [COUNT_W-1:0] beat_count_reg[0:COUNT_SLOTS-1];

  // Lane fields are 16 and 4 bits in every build.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] train_mask_field = s_tag[`PKD_TAG_TRAIN_MASK];
  wire [3:0] sf_lane_field = s_tag[`PKD_TAG_SF_LANE];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LANES-1:0] train_mask = train_mask_field[LANES-1:0];
  wire [COUNT_W-1:0] beat_count = count_lanes(train_mask);
  wire [TOTAL_W-1:0] total_next = total_reg + {{(TOTAL_W - COUNT_W) {1'b0}}, beat_count};
  wire sync_beat = s_valid & s_tag[`PKD_TAG_SYNC];
  wire start = (state_reg == ST_IDLE) & enable & sync_beat & s_tag[`PKD_TAG_SF_START];
  wire capture = (state_reg == ST_CAPTURE) & s_valid;
  wire capture_bad = capture &
      (~s_tag[`PKD_TAG_SYNC] | (s_tag[`PKD_TAG_GEN] != gen_reg) | (beat_count == {COUNT_W{1'b0}}));
  wire capture_last = capture & ~capture_bad & (total_next >= TRAIN_LEN[TOTAL_W-1:0]);
  wire write_beat = start | (capture & ~capture_bad);

  // Reader
  reg read_active_reg;
  reg [BEAT_ADDR_W-1:0] read_beat_reg;
  reg [LANE_BITS-1:0] read_lane_reg;
  reg [COUNT_W-1:0] read_left_reg;
  reg [INDEX_W-1:0] read_index_reg;
  wire read_last = read_active_reg & (read_index_reg == {INDEX_W{1'b1}});

  // Ends of the later steps, set below
  wire coarse_done;
  wire refine_done;
  wire finish_done;

  always @(posedge clk) begin
    if (!aresetn || abort || !enable) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg <= ST_CAPTURE;
          end
        end
        ST_CAPTURE: begin
          if (capture_bad) begin
            state_reg <= ST_IDLE;
          end else if (capture_last) begin
            state_reg <= ST_PASS1;
          end
        end
        ST_PASS1: begin
          if (coarse_done) begin
            state_reg <= ST_COARSE;
          end
        end
        ST_COARSE: begin
          if (refine_done) begin
            state_reg <= ST_PASS2;
          end
        end
        ST_PASS2: begin
          if (finish_done) begin
            state_reg <= ST_FINISH;
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (start) begin
      write_beat_reg <= {{(BEAT_ADDR_W - 1) {1'b0}}, 1'b1};
      total_reg      <= {{(TOTAL_W - COUNT_W) {1'b0}}, beat_count};
      first_lane_reg <= sf_lane_field[LANE_BITS-1:0];
      gen_reg        <= s_tag[`PKD_TAG_GEN];
      version_reg    <= s_version;
    end else if (capture && !capture_bad) begin
      write_beat_reg <= write_beat_reg + 1'b1;
      total_reg      <= total_next;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      beat_count_reg[0] <= beat_count;
    end else if (capture && !capture_bad) begin
      beat_count_reg[write_beat_reg] <= beat_count;
    end
  end

  // ==========================================================================
  // Training beats
  // ==========================================================================
  wire [BEAT_W-1:0] read_data;
  wire [BEAT_ADDR_W-1:0] ram_addr = write_beat ? (start ? {BEAT_ADDR_W{1'b0}} : write_beat_reg) : read_beat_reg;

  // The buffer has 2^n entries, of which TRAIN_BEATS are written, so that no
  // read address can pass the end of the array. The macro build places the
  // same macros as for TRAIN_BEATS entries.
  pkd_ram_sp #(
      .WIDTH(BEAT_W),
      .DEPTH(COUNT_SLOTS)
  ) u_beats (
      .clk  (clk),
      .ce   (write_beat | read_active_reg),
      .we   (write_beat),
      .addr (ram_addr),
      .wdata(s_data),
      .rdata(read_data)
  );

  // ==========================================================================
  // Reader, one training symbol per cycle in each pass
  // ==========================================================================
  wire pass1_begin = capture_last;
  wire pass2_begin = refine_done;

  always @(posedge clk) begin
    if (!aresetn || abort || !enable) begin
      read_active_reg <= 1'b0;
    end else if (pass1_begin || pass2_begin) begin
      read_active_reg <= 1'b1;
    end else if (read_last) begin
      read_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pass1_begin || pass2_begin) begin
      read_beat_reg  <= {BEAT_ADDR_W{1'b0}};
      read_lane_reg  <= first_lane_reg;
      read_left_reg  <= beat_count_reg[0];
      read_index_reg <= {INDEX_W{1'b0}};
    end else if (read_active_reg) begin
      read_lane_reg  <= read_lane_reg + 1'b1;
      read_index_reg <= read_index_reg + 1'b1;
      if (read_left_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
        read_beat_reg <= read_beat_reg + 1'b1;
        read_left_reg <= beat_count_reg[read_beat_reg+1'b1];
      end else begin
        read_left_reg <= read_left_reg - 1'b1;
      end
    end
  end

  // The pass of each read
  reg second_pass_reg;

  always @(posedge clk) begin
    if (pass1_begin) begin
      second_pass_reg <= 1'b0;
    end else if (pass2_begin) begin
      second_pass_reg <= 1'b1;
    end
  end

  // Read data stage
  reg read_valid_1_reg;
  reg [LANE_BITS-1:0] lane_1_reg;
  reg [INDEX_W-1:0] index_1_reg;
  reg pass_1_reg;

  always @(posedge clk) begin
    if (!aresetn || abort || !enable) begin
      read_valid_1_reg <= 1'b0;
    end else begin
      read_valid_1_reg <= read_active_reg;
    end
  end

  always @(posedge clk) begin
    lane_1_reg  <= read_lane_reg;
    index_1_reg <= read_index_reg;
    pass_1_reg  <= second_pass_reg;
  end

  // ==========================================================================
  // Products with the known training symbols
  // ==========================================================================
  reg u_valid_reg;
  reg [INDEX_W-1:0] u_index_reg;
  reg u_pass_reg;
  reg signed [U_W-1:0] u_re_reg[0:`PKD_POLS-1];
  reg signed [U_W-1:0] u_im_reg[0:`PKD_POLS-1];

  always @(posedge clk) begin
    if (!aresetn || abort || !enable) begin
      u_valid_reg <= 1'b0;
    end else begin
      u_valid_reg <= read_valid_1_reg;
    end
  end

  always @(posedge clk) begin
    u_index_reg <= index_1_reg;
    u_pass_reg  <= pass_1_reg;
  end

  generate
    for (pol = 0; pol < `PKD_POLS; pol = pol + 1) begin : g_known
      wire [BEAT_W/`PKD_POLS-1:0] pol_data = read_data[pol*LANES*CPX_W+:LANES*CPX_W];
      wire [CPX_W-1:0] symbol = pol_data[lane_1_reg*CPX_W+:CPX_W];
      wire signed [SYM_W-1:0] symbol_re = symbol[0+:SYM_W];
      wire signed [SYM_W-1:0] symbol_im = symbol[SYM_W+:SYM_W];
      wire signed [U_W-1:0] wide_re = {symbol_re[SYM_W-1], symbol_re};
      wire signed [U_W-1:0] wide_im = {symbol_im[SYM_W-1], symbol_im};
      wire [TRAIN_BITS-1:0] codes = (pol == 0) ? TRAIN_X : TRAIN_Y;
      wire [1:0] code = codes[{index_1_reg, 1'b0}+:2];
      wire signed [U_W-1:0] term_re_i = code[0] ? wide_re : -wide_re;
      wire signed [U_W-1:0] term_im_q = code[1] ? wide_im : -wide_im;
      wire signed [U_W-1:0] term_im_i = code[0] ? wide_im : -wide_im;
      wire signed [U_W-1:0] term_re_q = code[1] ? wide_re : -wide_re;

      always @(posedge clk) begin
        u_re_reg[pol] <= term_re_i + term_im_q;
        u_im_reg[pol] <= term_im_i - term_re_q;
      end
    end
  endgenerate

  // ==========================================================================
  // Pass 1: lag-1 correlation
  // ==========================================================================
  reg signed [U_W-1:0] last_re_reg[0:`PKD_POLS-1];
  reg signed [U_W-1:0] last_im_reg[0:`PKD_POLS-1];

  reg product_valid_reg;
  reg product_last_reg;
  reg signed [PRODUCT_W-1:0] product_rr_reg[0:`PKD_POLS-1];
  reg signed [PRODUCT_W-1:0] product_ii_reg[0:`PKD_POLS-1];
  reg signed [PRODUCT_W-1:0] product_ir_reg[0:`PKD_POLS-1];
  reg signed [PRODUCT_W-1:0] product_ri_reg[0:`PKD_POLS-1];

  reg pair_valid_reg;
  reg pair_last_reg;
  reg signed [PAIR_W-1:0] pair_re_reg[0:`PKD_POLS-1];
  reg signed [PAIR_W-1:0] pair_im_reg[0:`PKD_POLS-1];

  reg signed [Z_W-1:0] z_re_reg;
  reg signed [Z_W-1:0] z_im_reg;
  reg z_done_reg;

  wire pass1_sample = u_valid_reg & ~u_pass_reg;
  wire pass1_pair = pass1_sample & (u_index_reg != {INDEX_W{1'b0}});
  wire pass1_last = pass1_sample & (u_index_reg == {INDEX_W{1'b1}});

  always @(posedge clk) begin
    if (!aresetn || abort || !enable) begin
      product_valid_reg <= 1'b0;
      product_last_reg  <= 1'b0;
      pair_valid_reg    <= 1'b0;
      pair_last_reg     <= 1'b0;
      z_done_reg        <= 1'b0;
    end else begin
      product_valid_reg <= pass1_pair;
      product_last_reg  <= pass1_last;
      pair_valid_reg    <= product_valid_reg;
      pair_last_reg     <= product_last_reg;
      z_done_reg        <= pair_last_reg;
    end
  end

  generate
    for (pol = 0; pol < `PKD_POLS; pol = pol + 1) begin : g_lag
      always @(posedge clk) begin
        if (u_valid_reg) begin
          last_re_reg[pol] <= u_re_reg[pol];
          last_im_reg[pol] <= u_im_reg[pol];
        end
        product_rr_reg[pol] <= u_re_reg[pol] * last_re_reg[pol];
        product_ii_reg[pol] <= u_im_reg[pol] * last_im_reg[pol];
        product_ir_reg[pol] <= u_im_reg[pol] * last_re_reg[pol];
        product_ri_reg[pol] <= u_re_reg[pol] * last_im_reg[pol];
        pair_re_reg[pol] <= {product_rr_reg[pol][PRODUCT_W-1], product_rr_reg[pol]} +
                            {product_ii_reg[pol][PRODUCT_W-1], product_ii_reg[pol]};
        pair_im_reg[pol] <= {product_ir_reg[pol][PRODUCT_W-1], product_ir_reg[pol]} -
                            {product_ri_reg[pol][PRODUCT_W-1], product_ri_reg[pol]};
      end
    end
  endgenerate

  wire signed [Z_W-1:0] pair_re_x = {{(Z_W - PAIR_W) {pair_re_reg[0][PAIR_W-1]}}, pair_re_reg[0]};
  wire signed [Z_W-1:0] pair_re_y = {{(Z_W - PAIR_W) {pair_re_reg[1][PAIR_W-1]}}, pair_re_reg[1]};
  wire signed [Z_W-1:0] pair_im_x = {{(Z_W - PAIR_W) {pair_im_reg[0][PAIR_W-1]}}, pair_im_reg[0]};
  wire signed [Z_W-1:0] pair_im_y = {{(Z_W - PAIR_W) {pair_im_reg[1][PAIR_W-1]}}, pair_im_reg[1]};

  always @(posedge clk) begin
    if (pass1_begin) begin
      z_re_reg <= {Z_W{1'b0}};
      z_im_reg <= {Z_W{1'b0}};
    end else if (pair_valid_reg) begin
      z_re_reg <= z_re_reg + pair_re_x + pair_re_y;
      z_im_reg <= z_im_reg + pair_im_x + pair_im_y;
    end
  end

  // ==========================================================================
  // Coarse angle
  // ==========================================================================
  // Both parts are shifted by one amount, which keeps the angle.
  wire [Z_W-1:0] spread = (z_re_reg ^ {Z_W{z_re_reg[Z_W-1]}}) | (z_im_reg ^ {Z_W{z_im_reg[Z_W-1]}});
  wire [SHIFT_W+1:0] spread_length = bit_length(spread);
  wire [SHIFT_W+1:0] fit_length = CORDIC_W - 1;

  reg normalize_valid_reg;
  reg [SHIFT_W+1:0] shift_reg;
  reg signed [Z_W-1:0] hold_re_reg;
  reg signed [Z_W-1:0] hold_im_reg;

  reg coarse_in_valid_reg;
  reg signed [CORDIC_W-1:0] coarse_re_reg;
  reg signed [CORDIC_W-1:0] coarse_im_reg;

  always @(posedge clk) begin
    if (!aresetn || abort || !enable) begin
      normalize_valid_reg <= 1'b0;
      coarse_in_valid_reg <= 1'b0;
    end else begin
      normalize_valid_reg <= z_done_reg;
      coarse_in_valid_reg <= normalize_valid_reg;
    end
  end

  always @(posedge clk) begin
    shift_reg <= (spread_length > fit_length) ? spread_length - fit_length : {(SHIFT_W + 2) {1'b0}};
    hold_re_reg <= z_re_reg;
    hold_im_reg <= z_im_reg;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [Z_W-1:0] shifted_re = hold_re_reg >>> shift_reg;
  wire signed [Z_W-1:0] shifted_im = hold_im_reg >>> shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    coarse_re_reg <= shifted_re[CORDIC_W-1:0];
    coarse_im_reg <= shifted_im[CORDIC_W-1:0];
  end

  wire coarse_out_valid;
  wire [PHASE_W-1:0] coarse_phase;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CORDIC_W:0] coarse_magnitude;
  /* verilator lint_on UNUSEDSIGNAL */

  pkd_cordic #(
      .IN_W(CORDIC_W)
  ) u_coarse_cordic (
      .clk      (clk),
      .aresetn  (aresetn),
      .in_valid (coarse_in_valid_reg),
      .in_re    (coarse_re_reg),
      .in_im    (coarse_im_reg),
      .out_valid(coarse_out_valid),
      .out_phase(coarse_phase),
      .out_mag  (coarse_magnitude)
  );

  reg [PHASE_W-1:0] coarse_reg;

  always @(posedge clk) begin
    if (coarse_out_valid) begin
      coarse_reg <= coarse_phase;
    end
  end

  assign coarse_done = z_done_reg;
  assign refine_done = coarse_out_valid & (state_reg == ST_COARSE);

  // ==========================================================================
  // Pass 2: symbol angles and the slope
  // ==========================================================================
  wire pass2_sample = u_valid_reg & u_pass_reg;
  wire angle_valid[0:`PKD_POLS-1];
  wire [PHASE_W-1:0] angle[0:`PKD_POLS-1];

  generate
    for (pol = 0; pol < `PKD_POLS; pol = pol + 1) begin : g_angle
      /* verilator lint_off UNUSEDSIGNAL */
      wire [U_W:0] magnitude;
      /* verilator lint_on UNUSEDSIGNAL */

      pkd_cordic #(
          .IN_W(U_W)
      ) u_cordic (
          .clk      (clk),
          .aresetn  (aresetn),
          .in_valid (pass2_sample),
          .in_re    (u_re_reg[pol]),
          .in_im    (u_im_reg[pol]),
          .out_valid(angle_valid[pol]),
          .out_phase(angle[pol]),
          .out_mag  (magnitude)
      );
    end
  endgenerate

  reg [INDEX_W-1:0] angle_index_reg;
  reg [PHASE_W-1:0] last_angle_reg[0:`PKD_POLS-1];

  wire angle_in = angle_valid[0] & (state_reg == ST_PASS2);

  always @(posedge clk) begin
    if (pass2_begin) begin
      angle_index_reg <= {INDEX_W{1'b0}};
    end else if (angle_in) begin
      angle_index_reg   <= angle_index_reg + 1'b1;
      last_angle_reg[0] <= angle[0];
      last_angle_reg[1] <= angle[1];
    end
  end

  // Phase step against the coarse angle, with its weight t(64 - t)
  wire [PHASE_W-1:0] rho_x = angle[0] - last_angle_reg[0] - coarse_reg;
  wire [PHASE_W-1:0] rho_y = angle[1] - last_angle_reg[1] - coarse_reg;
  wire [INDEX_W:0] weight_left = 7'd64 - {1'b0, angle_index_reg};
  wire [WEIGHT_W-1:0] weight = angle_index_reg * weight_left;

  reg rho_valid_reg;
  reg rho_last_reg;
  reg signed [RHO_W-1:0] rho_reg;
  reg [WEIGHT_W-1:0] weight_reg;

  reg term_valid_reg;
  reg term_last_reg;
  reg signed [TERM_W-1:0] term_reg;

  reg signed [R_W-1:0] slope_reg;
  reg slope_done_reg;

  always @(posedge clk) begin
    if (!aresetn || abort || !enable) begin
      rho_valid_reg  <= 1'b0;
      rho_last_reg   <= 1'b0;
      term_valid_reg <= 1'b0;
      term_last_reg  <= 1'b0;
      slope_done_reg <= 1'b0;
    end else begin
      rho_valid_reg  <= angle_in & (angle_index_reg != {INDEX_W{1'b0}});
      rho_last_reg   <= angle_in & (angle_index_reg == {INDEX_W{1'b1}});
      term_valid_reg <= rho_valid_reg;
      term_last_reg  <= rho_last_reg;
      slope_done_reg <= term_last_reg;
    end
  end

  always @(posedge clk) begin
    rho_reg    <= {rho_x[PHASE_W-1], rho_x} + {rho_y[PHASE_W-1], rho_y};
    weight_reg <= weight;
    term_reg   <= rho_reg * $signed({1'b0, weight_reg});
  end

  always @(posedge clk) begin
    if (pass2_begin) begin
      slope_reg <= {R_W{1'b0}};
    end else if (term_valid_reg) begin
      slope_reg <= slope_reg + {{(R_W - TERM_W) {term_reg[TERM_W-1]}}, term_reg};
    end
  end

  assign finish_done = slope_done_reg;

  // ==========================================================================
  // Estimate
  // ==========================================================================
  wire signed [SCALED_W-1:0] slope_scaled = slope_reg[R_W-1:R_DROP];

  reg final_valid_reg;
  reg signed [FINAL_W-1:0] final_reg;
  reg out_valid_reg;
  reg [STEP_W-1:0] out_estimate_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [FINAL_W-1:0] final_shifted = final_reg >>> FINAL_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [STEP_W-1:0] coarse_step = {coarse_reg, 8'd0};

  always @(posedge clk) begin
    if (!aresetn || abort || !enable) begin
      final_valid_reg <= 1'b0;
      out_valid_reg   <= 1'b0;
    end else begin
      final_valid_reg <= (state_reg == ST_FINISH);
      out_valid_reg   <= final_valid_reg;
    end
  end

  always @(posedge clk) begin
    final_reg        <= slope_scaled * $signed({1'b0, SLOPE_SCALE});
    out_estimate_reg <= coarse_step + final_shifted[STEP_W-1:0];
  end

  assign estimate_valid   = out_valid_reg;
  assign estimate         = out_estimate_reg;
  assign estimate_version = version_reg;
  assign estimate_gen     = gen_reg;

endmodule
