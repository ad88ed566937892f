// ============================================================================
// pkd_freq_rec.v : NCO derotator and pilot phase measurement
// ============================================================================
`include "pkd_defines.vh"

module pkd_freq_rec #(
    parameter LANES = 16
) (
    input  wire                                      clk,
    input  wire                                      aresetn,
    input  wire                                      s_valid,
    input  wire [`PKD_POLS*LANES*`PKD_SYM_CPX_W-1:0] s_data,
    input  wire [                    `PKD_TAG_W-1:0] s_tag,
    input  wire [                    `PKD_CFG_W-1:0] cfg_bank0,
    input  wire [                    `PKD_CFG_W-1:0] cfg_bank1,
    input  wire [                              15:0] freq_step,
    input  wire                                      freq_acquire,
    input  wire                                      freq_loop,
    input  wire                                      freq_alias,
    input  wire [                               3:0] freq_kp,
    input  wire [                               3:0] freq_ki,
    input  wire [                               2:0] seq_state,
    input  wire                                      seq_restart,
    input  wire                                      alias_step,
    input  wire                                      alias_step_down,
    output wire                                      m_valid,
    output wire [`PKD_POLS*LANES*`PKD_SYM_CPX_W-1:0] m_data,
    output wire [                    `PKD_TAG_W-1:0] m_tag,
    output wire [                  16*LANES-1:0] m_nco_phase,
    output wire                                      pilot_valid,
    output wire [                  `PKD_PHASE_W-1:0] pilot_phase_x,
    output wire [                  `PKD_PHASE_W-1:0] pilot_phase_y,
    output wire [                   `PKD_BSEQ_W-1:0] pilot_block_seq,
    output wire                                      pilot_sf,
    output wire                                      pilot_epoch,
    output wire [                    `PKD_GEN_W-1:0] pilot_gen,
    output wire [                              23:0] nco_step,
    output wire                                      freq_acq_done,
    output wire                                      freq_acq_pending,
    output wire                                      freq_loop_active,
    output wire                                      alias_run,
    output wire                                      alias_restart
);

  // ==========================================================================
  // Widths and timing
  // ==========================================================================
  localparam SYM_W = `PKD_SYM_W;
  localparam CPX_W = `PKD_SYM_CPX_W;
  localparam PHASE_W = `PKD_PHASE_W;
  localparam STEP_W = 24;
  localparam VERSION_W = 8;
  localparam LANE_W = `PKD_LANE_W;
  localparam BEAT_W = `PKD_POLS * LANES * CPX_W;
  localparam POS_W = $clog2(LANES);
  localparam COUNT_W = POS_W + 1;
  localparam TRIG_W = 16;
  localparam ROTATE_SHIFT = 15;
  localparam PRODUCT_W = SYM_W + 1;
  localparam BEAT_DELAY = 7;
  localparam CORDIC_LATENCY = 16;
  localparam PILOT_INFO_W = PHASE_W + `PKD_BSEQ_W + 1 + 1 + `PKD_GEN_W + VERSION_W;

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

  genvar lane;
  genvar pol;
  genvar step;

  // ==========================================================================
  // Stage 1: input register and step multiples
  // ==========================================================================
  reg                  valid_1_reg;
  reg [    BEAT_W-1:0] data_1_reg;
  reg [`PKD_TAG_W-1:0] tag_1_reg;
  reg [   COUNT_W-1:0] count_1_reg;
  reg [    STEP_W-1:0] step_reg;

  // Negated multiples m * step for m = 0 to LANES, so the derotation phase
  // comes from one add per lane. A full beat takes the last one.
  reg [    STEP_W-1:0] multiple_reg      [0:LANES-1];
  reg [    STEP_W-1:0] full_multiple_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      valid_1_reg <= 1'b0;
    end else begin
      valid_1_reg <= s_valid;
    end
  end

  // Step in the cycle before the beat, with its version
  wire [   STEP_W-1:0] step_now;
  wire [VERSION_W-1:0] version_now;
  reg  [VERSION_W-1:0] version_delay_reg;
  reg  [VERSION_W-1:0] version_reg       [1:BEAT_DELAY];

  always @(posedge clk) begin
    data_1_reg        <= s_data;
    tag_1_reg         <= s_tag;
    count_1_reg       <= count_lanes(s_tag[LANES-1:0]);
    step_reg          <= step_now;
    version_delay_reg <= version_now;
    version_reg[1]    <= version_delay_reg;
  end

  generate
    for (step = 2; step <= BEAT_DELAY; step = step + 1) begin : g_version_delay
      always @(posedge clk) begin
        version_reg[step] <= version_reg[step-1];
      end
    end
  endgenerate

  generate
    for (step = 0; step < LANES; step = step + 1) begin : g_multiple
      localparam [STEP_W-1:0] FACTOR = step;
      always @(posedge clk) begin
        multiple_reg[step] <= {STEP_W{1'b0}} - FACTOR * step_reg;
      end
    end
  endgenerate

  localparam integer FULL_COUNT = LANES;
  localparam [STEP_W-1:0] FULL_FACTOR = FULL_COUNT[STEP_W-1:0];

  always @(posedge clk) begin
    full_multiple_reg <= {STEP_W{1'b0}} - FULL_FACTOR * step_reg;
  end

  // A count of LANES has its low bits clear.
  wire [STEP_W-1:0] increment_1 = count_1_reg[POS_W] ? full_multiple_reg
                                                      : multiple_reg[count_1_reg[POS_W-1:0]];

  // Lane fields are LANE_W bits, and only their low POS_W bits name a lane.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANE_W-1:0] head_1 = tag_1_reg[`PKD_TAG_HEAD_LANE];
  wire [LANE_W-1:0] grid_lane_1 = tag_1_reg[`PKD_TAG_GRID_LANE];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [POS_W-1:0] grid_position_1 = grid_lane_1[POS_W-1:0] - head_1[POS_W-1:0];
  wire [1:0] grid_code_1[0:`PKD_POLS-1];

  assign grid_code_1[0] = tag_1_reg[`PKD_TAG_GRID_SYM_X];
  assign grid_code_1[1] = tag_1_reg[`PKD_TAG_GRID_SYM_Y];

  // ==========================================================================
  // Stage 2: lane offsets, beat increment and grid lane select
  // ==========================================================================
  reg valid_2_reg;
  reg [BEAT_W-1:0] data_2_reg;
  reg [`PKD_TAG_W-1:0] tag_2_reg;
  reg [STEP_W-1:0] increment_2_reg;
  reg [STEP_W-1:0] offset_2_reg[0:LANES-1];
  reg [STEP_W-1:0] grid_offset_2_reg;
  reg [CPX_W-1:0] grid_symbol_2_reg[0:`PKD_POLS-1];
  reg [1:0] grid_code_2_reg[0:`PKD_POLS-1];

  wire pilot_1 = valid_1_reg & tag_1_reg[`PKD_TAG_SYNC] & tag_1_reg[`PKD_TAG_GRID];
  reg pilot_2_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      valid_2_reg <= 1'b0;
      pilot_2_reg <= 1'b0;
    end else begin
      valid_2_reg <= valid_1_reg;
      pilot_2_reg <= pilot_1;
    end
  end

  always @(posedge clk) begin
    data_2_reg        <= data_1_reg;
    tag_2_reg         <= tag_1_reg;
    increment_2_reg   <= increment_1;
    grid_offset_2_reg <= multiple_reg[grid_position_1];
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_offset
      localparam [POS_W-1:0] LANE_INDEX = lane;
      wire [POS_W-1:0] position = LANE_INDEX - head_1[POS_W-1:0];
      always @(posedge clk) begin
        offset_2_reg[lane] <= multiple_reg[position];
      end
    end

    for (pol = 0; pol < `PKD_POLS; pol = pol + 1) begin : g_grid_select
      wire [CPX_W-1:0] lane_symbol[0:LANES-1];
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        assign lane_symbol[lane] = data_1_reg[(pol*LANES+lane)*CPX_W+:CPX_W];
      end
      always @(posedge clk) begin
        grid_symbol_2_reg[pol] <= lane_symbol[grid_lane_1[POS_W-1:0]];
        grid_code_2_reg[pol]   <= grid_code_1[pol];
      end
    end
  endgenerate

  // ==========================================================================
  // Stage 3: NCO accumulator, lane phases and pilot products
  // ==========================================================================
  // The accumulator holds minus the phase of the next beat's head symbol.
  reg  [STEP_W-1:0] nco_reg;
  wire [STEP_W-1:0] nco_next = valid_2_reg ? nco_reg + increment_2_reg : nco_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      nco_reg <= {STEP_W{1'b0}};
    end else begin
      nco_reg <= nco_next;
    end
  end

  reg        [   PHASE_W-1:0] angle_3_reg      [    0:LANES-1];
  reg        [   PHASE_W-1:0] grid_angle_3_reg;
  reg        [    BEAT_W-1:0] data_3_reg;
  reg        [`PKD_TAG_W-1:0] tag_3_reg;
  reg                         valid_3_reg;
  reg                         pilot_3_reg;
  reg signed [ PRODUCT_W-1:0] product_re_3_reg [0:`PKD_POLS-1];
  reg signed [ PRODUCT_W-1:0] product_im_3_reg [0:`PKD_POLS-1];

  always @(posedge clk) begin
    if (!aresetn) begin
      valid_3_reg <= 1'b0;
      pilot_3_reg <= 1'b0;
    end else begin
      valid_3_reg <= valid_2_reg;
      pilot_3_reg <= pilot_2_reg;
    end
  end

  // The derotation angle is the high part of minus the phase.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [STEP_W-1:0] grid_angle_wide = nco_reg + grid_offset_2_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    data_3_reg       <= data_2_reg;
    tag_3_reg        <= tag_2_reg;
    grid_angle_3_reg <= grid_angle_wide[STEP_W-1-:PHASE_W];
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_angle
      /* verilator lint_off UNUSEDSIGNAL */
      wire [STEP_W-1:0] angle_wide = nco_reg + offset_2_reg[lane];
      /* verilator lint_on UNUSEDSIGNAL */
      always @(posedge clk) begin
        angle_3_reg[lane] <= angle_wide[STEP_W-1-:PHASE_W];
      end
    end

    // Product with the conjugate known point
    for (pol = 0; pol < `PKD_POLS; pol = pol + 1) begin : g_product
      wire signed [    SYM_W-1:0] symbol_re = grid_symbol_2_reg[pol][0+:SYM_W];
      wire signed [    SYM_W-1:0] symbol_im = grid_symbol_2_reg[pol][SYM_W+:SYM_W];
      wire signed [PRODUCT_W-1:0] wide_re = {symbol_re[SYM_W-1], symbol_re};
      wire signed [PRODUCT_W-1:0] wide_im = {symbol_im[SYM_W-1], symbol_im};
      wire                        sign_i = grid_code_2_reg[pol][0];
      wire                        sign_q = grid_code_2_reg[pol][1];
      wire signed [PRODUCT_W-1:0] term_re_i = sign_i ? wide_re : -wide_re;
      wire signed [PRODUCT_W-1:0] term_im_q = sign_q ? wide_im : -wide_im;
      wire signed [PRODUCT_W-1:0] term_im_i = sign_i ? wide_im : -wide_im;
      wire signed [PRODUCT_W-1:0] term_re_q = sign_q ? wide_re : -wide_re;

      always @(posedge clk) begin
        product_re_3_reg[pol] <= term_re_i + term_im_q;
        product_im_3_reg[pol] <= term_im_i - term_re_q;
      end
    end
  endgenerate

  // ==========================================================================
  // Stages 4 to 7: sine and cosine, then the derotation
  // ==========================================================================
  reg [BEAT_W-1:0] data_4_reg;
  reg [BEAT_W-1:0] data_5_reg;

  always @(posedge clk) begin
    data_4_reg <= data_3_reg;
    data_5_reg <= data_4_reg;
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_derotate
      wire signed [TRIG_W-1:0] cosine;
      wire signed [TRIG_W-1:0] sine;

      pkd_sincos #(
          .OUT_W(TRIG_W)
      ) u_sincos (
          .clk    (clk),
          .phase  (angle_3_reg[lane]),
          .cos_out(cosine),
          .sin_out(sine)
      );

      for (pol = 0; pol < `PKD_POLS; pol = pol + 1) begin : g_pol
        localparam OFFSET = (pol * LANES + lane) * CPX_W;
        wire signed [SYM_W-1:0] rotated_re;
        wire signed [SYM_W-1:0] rotated_im;

        pkd_cmul #(
            .A_W  (SYM_W),
            .B_W  (TRIG_W),
            .P_W  (SYM_W),
            .SHIFT(ROTATE_SHIFT)
        ) u_cmul (
            .clk (clk),
            .a_re(data_5_reg[OFFSET+:SYM_W]),
            .a_im(data_5_reg[OFFSET+SYM_W+:SYM_W]),
            .b_re(cosine),
            .b_im(sine),
            .p_re(rotated_re),
            .p_im(rotated_im)
        );

        assign m_data[OFFSET+:CPX_W] = {rotated_im, rotated_re};
      end
    end
  endgenerate

  // Valid and tag delay
  reg [BEAT_DELAY-4:0] valid_delay_reg;
  reg [`PKD_TAG_W-1:0] tag_delay_reg[4:BEAT_DELAY];

  always @(posedge clk) begin
    if (!aresetn) begin
      valid_delay_reg <= {(BEAT_DELAY - 3) {1'b0}};
    end else begin
      valid_delay_reg <= {valid_delay_reg[BEAT_DELAY-5:0], valid_3_reg};
    end
  end

  always @(posedge clk) begin
    tag_delay_reg[4] <= tag_3_reg;
  end

  generate
    for (step = 5; step <= BEAT_DELAY; step = step + 1) begin : g_tag_delay
      always @(posedge clk) begin
        tag_delay_reg[step] <= tag_delay_reg[step-1];
      end
    end
  endgenerate

  assign m_valid = valid_delay_reg[BEAT_DELAY-4];
  assign m_tag   = tag_delay_reg[BEAT_DELAY];

  // NCO phase of each lane, for the adaptation regressor in the store. The
  // angles above are the negated phases that the derotation uses.
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_nco_out
      reg [PHASE_W-1:0] angle_delay_reg[4:BEAT_DELAY];

      always @(posedge clk) begin
        angle_delay_reg[4] <= angle_3_reg[lane];
      end

      for (step = 5; step <= BEAT_DELAY; step = step + 1) begin : g_step
        always @(posedge clk) begin
          angle_delay_reg[step] <= angle_delay_reg[step-1];
        end
      end

      assign m_nco_phase[lane*PHASE_W+:PHASE_W] = {PHASE_W{1'b0}} - angle_delay_reg[BEAT_DELAY];
    end
  endgenerate

  // ==========================================================================
  // Stages 4 to 20: pilot angles
  // ==========================================================================
  wire [PHASE_W-1:0] cordic_phase[0:`PKD_POLS-1];
  wire               cordic_valid[0:`PKD_POLS-1];

  generate
    for (pol = 0; pol < `PKD_POLS; pol = pol + 1) begin : g_cordic
      // The magnitude is not used by the pilot path.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PRODUCT_W:0] magnitude;
      /* verilator lint_on UNUSEDSIGNAL */

      pkd_cordic #(
          .IN_W(PRODUCT_W)
      ) u_cordic (
          .clk      (clk),
          .aresetn  (aresetn),
          .in_valid (pilot_3_reg),
          .in_re    (product_re_3_reg[pol]),
          .in_im    (product_im_3_reg[pol]),
          .out_valid(cordic_valid[pol]),
          .out_phase(cordic_phase[pol]),
          .out_mag  (magnitude)
      );
    end
  endgenerate

  // Pilot fields beside the CORDIC
  wire [`PKD_BSEQ_W-1:0] block_seq_3 = tag_3_reg[`PKD_TAG_BLOCK_SEQ];
  wire block_ofs_zero_3 = ~|tag_3_reg[`PKD_TAG_BLOCK_OFS];
  wire [`PKD_BSEQ_W-1:0] pilot_block_3 = block_ofs_zero_3 ? block_seq_3 : block_seq_3 + 1'b1;
  wire [PILOT_INFO_W-1:0] pilot_info_3 = {
    grid_angle_3_reg,
    pilot_block_3,
    tag_3_reg[`PKD_TAG_SF_START],
    tag_3_reg[`PKD_TAG_EPOCH],
    tag_3_reg[`PKD_TAG_GEN],
    version_reg[3]
  };

  reg [PILOT_INFO_W-1:0] pilot_info_reg[1:CORDIC_LATENCY];

  always @(posedge clk) begin
    pilot_info_reg[1] <= pilot_info_3;
  end

  generate
    for (step = 2; step <= CORDIC_LATENCY; step = step + 1) begin : g_pilot_delay
      always @(posedge clk) begin
        pilot_info_reg[step] <= pilot_info_reg[step-1];
      end
    end
  endgenerate

  wire [PILOT_INFO_W-1:0] pilot_info_last = pilot_info_reg[CORDIC_LATENCY];
  wire [PHASE_W-1:0] grid_angle_last = pilot_info_last[PILOT_INFO_W-1-:PHASE_W];

  reg pilot_valid_reg;
  reg [PHASE_W-1:0] pilot_phase_reg[0:`PKD_POLS-1];
  reg [`PKD_BSEQ_W-1:0] pilot_block_reg;
  reg pilot_sf_reg;
  reg pilot_epoch_reg;
  reg [`PKD_GEN_W-1:0] pilot_gen_reg;
  reg [VERSION_W-1:0] pilot_version_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      pilot_valid_reg <= 1'b0;
    end else begin
      pilot_valid_reg <= cordic_valid[0];
    end
  end

  // The grid angle is minus the NCO phase, so adding it removes the NCO.
  always @(posedge clk) begin
    pilot_phase_reg[0] <= cordic_phase[0] + grid_angle_last;
    pilot_phase_reg[1] <= cordic_phase[1] + grid_angle_last;
    {pilot_block_reg, pilot_sf_reg, pilot_epoch_reg, pilot_gen_reg, pilot_version_reg} <=
        pilot_info_last[PILOT_INFO_W-PHASE_W-1:0];
  end

  assign pilot_valid     = pilot_valid_reg;
  assign pilot_phase_x   = pilot_phase_reg[0];
  assign pilot_phase_y   = pilot_phase_reg[1];
  assign pilot_block_seq = pilot_block_reg;
  assign pilot_sf        = pilot_sf_reg;
  assign pilot_epoch     = pilot_epoch_reg;
  assign pilot_gen       = pilot_gen_reg;

  // ==========================================================================
  // Step register and fine loop
  // ==========================================================================
  wire                  estimate_valid;
  wire [    STEP_W-1:0] estimate;
  wire [ VERSION_W-1:0] estimate_version;
  wire [`PKD_GEN_W-1:0] estimate_gen;
  wire                  acq_pending;

  pkd_freq_loop u_loop (
      .clk             (clk),
      .aresetn         (aresetn),
      .freq_step       (freq_step),
      .freq_acquire    (freq_acquire),
      .freq_loop       (freq_loop),
      .freq_alias      (freq_alias),
      .freq_kp         (freq_kp),
      .freq_ki         (freq_ki),
      .seq_state       (seq_state),
      .seq_restart     (seq_restart),
      .alias_step      (alias_step),
      .alias_step_down (alias_step_down),
      .cfg_bank0       (cfg_bank0),
      .cfg_bank1       (cfg_bank1),
      .pilot_valid     (pilot_valid_reg),
      .pilot_phase_x   (pilot_phase_reg[0]),
      .pilot_phase_y   (pilot_phase_reg[1]),
      .pilot_block_seq (pilot_block_reg),
      .pilot_epoch     (pilot_epoch_reg),
      .pilot_gen       (pilot_gen_reg),
      .pilot_version   (pilot_version_reg),
      .tap_valid       (m_valid),
      .tap_sync        (m_tag[`PKD_TAG_SYNC]),
      .tap_gen         (m_tag[`PKD_TAG_GEN]),
      .estimate_valid  (estimate_valid),
      .estimate        (estimate),
      .estimate_version(estimate_version),
      .estimate_gen    (estimate_gen),
      .step            (step_now),
      .step_version    (version_now),
      .acq_pending     (acq_pending),
      .acq_done        (freq_acq_done),
      .loop_active     (freq_loop_active),
      .alias_run       (alias_run),
      .alias_restart   (alias_restart)
  );

  // ==========================================================================
  // Training estimate on the derotated beats
  // ==========================================================================
  pkd_freq_train #(
      .LANES(LANES)
  ) u_train (
      .clk             (clk),
      .aresetn         (aresetn),
      .enable          (acq_pending),
      .abort           (seq_restart),
      .s_valid         (m_valid),
      .s_data          (m_data),
      .s_tag           (m_tag),
      .s_version       (version_reg[BEAT_DELAY]),
      .estimate_valid  (estimate_valid),
      .estimate        (estimate),
      .estimate_version(estimate_version),
      .estimate_gen    (estimate_gen)
  );

  assign nco_step         = step_now;
  assign freq_acq_pending = acq_pending;

endmodule
