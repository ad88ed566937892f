// ============================================================================
// pkd_phase_out.v : moving average, derotation and hard decisions
// ============================================================================
`include "pkd_defines.vh"

module pkd_phase_out #(
    parameter LANES = 16
) (
    input  wire                  clk,
    input  wire                  aresetn,
    input  wire                  s_valid,
    input  wire [  48*LANES-1:0] s_data,
    input  wire [`PKD_TAG_W-1:0] s_tag,
    input  wire [  32*LANES-1:0] s_phase,
    input  wire [          23:0] s_llr_scale,
    // Only the format and the moving-average length are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`PKD_CFG_W-1:0] cfg_bank0,
    input  wire [`PKD_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                  m_valid,
    output wire [  48*LANES-1:0] m_data,
    output wire [`PKD_TAG_W-1:0] m_tag,
    output wire [  32*LANES-1:0] m_phase,
    output wire [          23:0] m_llr_scale,
    output wire [  48*LANES-1:0] m_decision,

    // Decision-directed error for the equalizer adaptation
    input  wire                           s_reg_valid,
    input  wire [      `PKD_EQ_REG_W-1:0] s_regressor,
    input  wire [                   15:0] s_reg_phase,
    input  wire [                    1:0] sync_hypothesis,
    input  wire [                    5:0] dd_ref_scale,
    output wire                           m_dd_valid,
    output wire                           m_dd_pilot,
    output wire [`PKD_EQ_ERROR_BUS_W-1:0] m_dd_error,
    output wire [      `PKD_EQ_REG_W-1:0] m_dd_regressor
);

  // ==========================================================================
  // Widths and depths
  // ==========================================================================
  localparam PHASE_W = `PKD_PHASE_W;
  localparam CPX_W = `PKD_SYM_CPX_W;
  localparam ACC_W = 24;
  localparam POLS = `PKD_POLS;
  localparam ROW_ACC_W = LANES * ACC_W;
  localparam ROW_PHASE_W = LANES * PHASE_W;

  // Rows kept before and after the output row
  localparam HISTORY = (16 + LANES - 1) / LANES;
  localparam AHEAD = (15 + LANES - 1) / LANES;
  localparam SLOTS = HISTORY + AHEAD + 1;
  localparam FLAT = SLOTS * LANES;
  localparam FLAT_W = (FLAT > 32) ? 6 : 5;
  localparam FLAT_SPAN = 1 << FLAT_W;

  localparam PREFIX_STAGES = 7;
  localparam SLICE_STAGES = 6;
  localparam TAIL_STAGES = 4 + SLICE_STAGES;
  // The row's adaptation regressor travels below the tag: {valid, phase, regressor}
  localparam REG_BUNDLE_W = 1 + 16 + `PKD_EQ_REG_W;
  localparam PAYLOAD_W = LANES + 48 * LANES + 32 * LANES + `PKD_TAG_W + 24 + REG_BUNDLE_W;
  localparam ROW_W = `PKD_TAG_W + 24 + REG_BUNDLE_W;

  // ==========================================================================
  // Window reciprocal
  // ==========================================================================
  // Entry Lm is round(2^16/Lm). The divide acts on the loop constant only,
  // so this is a table. Lm = 1 always gives R = 0, so that entry only has to
  // fit.
  // These functions only build constant tables at elaboration, so
  // their bodies are left out of line and branch coverage.
  /* verilator coverage_off */
  function [15:0] window_recip;
    input [4:0] length;
    integer index;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [31:0] quot;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      window_recip = 16'hffff;
      for (index = 2; index < 32; index = index + 1) begin
        if (length == index[4:0]) begin
          quot = (32'd131072 + index) / (2 * index);
          window_recip = quot[15:0];
        end
      end
    end
  endfunction
  /* verilator coverage_on */

  wire [32*16-1:0] recip_table;

  genvar length_index;
  generate
    for (length_index = 0; length_index < 32; length_index = length_index + 1) begin : g_recip
      localparam [4:0] LENGTH = length_index;
      localparam [15:0] RECIP = window_recip(LENGTH);
      assign recip_table[length_index*16+:16] = RECIP;
    end
  endgenerate

  // ==========================================================================
  // Lock generation starts and lane epochs
  // ==========================================================================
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

  wire gen_start = !seen_reg || (s_tag[`PKD_TAG_GEN] != last_gen_reg);

  // Lanes before a superframe start keep the epoch of the row before. The
  // first row of a generation has none, so all its lanes take TAG_EPOCH.
  wire row_epoch = s_tag[`PKD_TAG_EPOCH];
  wire previous_epoch = gen_start ? row_epoch : last_epoch_reg;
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

  // ==========================================================================
  // Prefix sums, stages 1 to 7
  // ==========================================================================
  wire [ROW_ACC_W-1:0] new_unwrapped[0:POLS-1];
  wire [ROW_ACC_W-1:0] new_sum[0:POLS-1];

  genvar pol;
  generate
    for (pol = 0; pol < POLS; pol = pol + 1) begin : g_prefix
      pkd_phase_prefix #(
          .LANES(LANES)
      ) u_prefix (
          .clk        (clk),
          .aresetn    (aresetn),
          .s_valid    (s_valid),
          .s_phase    (s_phase[pol*ROW_PHASE_W+:ROW_PHASE_W]),
          .m_unwrapped(new_unwrapped[pol]),
          .m_sum      (new_sum[pol])
      );
    end
  endgenerate

  reg [PREFIX_STAGES-1:0] prefix_valid_reg;
  reg [PREFIX_STAGES-1:0] prefix_start_reg;
  reg [PAYLOAD_W-1:0] prefix_payload_reg[0:PREFIX_STAGES-1];
  integer stage;

  always @(posedge clk) begin
    if (!aresetn) begin
      prefix_valid_reg <= {PREFIX_STAGES{1'b0}};
      prefix_start_reg <= {PREFIX_STAGES{1'b0}};
    end else begin
      prefix_valid_reg <= {prefix_valid_reg[PREFIX_STAGES-2:0], s_valid};
      prefix_start_reg <= {prefix_start_reg[PREFIX_STAGES-2:0], s_valid & gen_start};
    end
  end

  always @(posedge clk) begin
    prefix_payload_reg[0] <= {
      lane_epoch, s_data, s_phase, s_tag, s_llr_scale, s_reg_valid, s_reg_phase, s_regressor
    };
    for (stage = 1; stage < PREFIX_STAGES; stage = stage + 1) begin
      prefix_payload_reg[stage] <= prefix_payload_reg[stage-1];
    end
  end

  wire arrive = prefix_valid_reg[PREFIX_STAGES-1];
  wire arrive_start = prefix_start_reg[PREFIX_STAGES-1];
  wire [PAYLOAD_W-1:0] arrive_payload = prefix_payload_reg[PREFIX_STAGES-1];

  // ==========================================================================
  // Row buffer, ages 1 to SLOTS - 1
  // ==========================================================================
  // Age 0 is the row arriving now, age AHEAD the row whose window completes
  // with it, and the oldest age holds the history.
  reg [ROW_ACC_W-1:0] sum_buf[0:POLS-1][1:SLOTS-1];
  reg [ROW_ACC_W-1:0] unwrap_buf[0:POLS-1][1:SLOTS-1];
  reg [SLOTS-1:1] occupied_reg;
  reg [SLOTS-1:1] start_buf_reg;
  reg [PAYLOAD_W-1:0] payload_buf[1:AHEAD];
  integer age;
  integer pol_index;

  always @(posedge clk) begin
    if (!aresetn) begin
      occupied_reg  <= {(SLOTS - 1) {1'b0}};
      start_buf_reg <= {(SLOTS - 1) {1'b0}};
    end else if (arrive) begin
      occupied_reg[1]  <= 1'b1;
      start_buf_reg[1] <= arrive_start;
      for (age = 2; age < SLOTS; age = age + 1) begin
        occupied_reg[age]  <= occupied_reg[age-1];
        start_buf_reg[age] <= start_buf_reg[age-1];
      end
    end
  end

  always @(posedge clk) begin
    if (arrive) begin
      for (pol_index = 0; pol_index < POLS; pol_index = pol_index + 1) begin
        sum_buf[pol_index][1]    <= new_sum[pol_index];
        unwrap_buf[pol_index][1] <= new_unwrapped[pol_index];
        for (age = 2; age < SLOTS; age = age + 1) begin
          sum_buf[pol_index][age]    <= sum_buf[pol_index][age-1];
          unwrap_buf[pol_index][age] <= unwrap_buf[pol_index][age-1];
        end
      end
      payload_buf[1] <= arrive_payload;
      for (age = 2; age <= AHEAD; age = age + 1) begin
        payload_buf[age] <= payload_buf[age-1];
      end
    end
  end

  // ==========================================================================
  // Stage 8: window selection
  // ==========================================================================
  localparam PAYLOAD_EPOCH_LSB = PAYLOAD_W - LANES;

  wire [PAYLOAD_W-1:0] out_payload = payload_buf[AHEAD];
  wire [LANES-1:0] out_lane_epoch = out_payload[PAYLOAD_EPOCH_LSB+:LANES];

  // Window of each bank
  wire [4:0] length_bank0 = (cfg_bank0[`PKD_CFG_MA_LEN] == 5'd0) ? 5'd1 : cfg_bank0[`PKD_CFG_MA_LEN];
  wire [4:0] length_bank1 = (cfg_bank1[`PKD_CFG_MA_LEN] == 5'd0) ? 5'd1 : cfg_bank1[`PKD_CFG_MA_LEN];
  wire [15:0] recip_bank0 = recip_table[length_bank0*16+:16];
  wire [15:0] recip_bank1 = recip_table[length_bank1*16+:16];

  // A window takes the length of its centre symbol, also where it spans an
  // epoch flip.
  reg [5*LANES-1:0] lane_length;
  reg [5*LANES-1:0] lane_lead;
  reg [5*LANES-1:0] lane_lag;
  reg [16*LANES-1:0] lane_recip;
  reg [2*LANES-1:0] lane_format;

  always @* begin
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      if (out_lane_epoch[lane_index]) begin
        lane_length[5*lane_index+:5]  = length_bank1;
        lane_recip[16*lane_index+:16] = recip_bank1;
        lane_format[2*lane_index+:2]  = cfg_bank1[`PKD_CFG_FORMAT];
      end else begin
        lane_length[5*lane_index+:5]  = length_bank0;
        lane_recip[16*lane_index+:16] = recip_bank0;
        lane_format[2*lane_index+:2]  = cfg_bank0[`PKD_CFG_FORMAT];
      end
      lane_lead[5*lane_index+:5] = (lane_length[5*lane_index+:5] - 5'd1) >> 1;
      lane_lag[5*lane_index+:5]  = lane_length[5*lane_index+:5] >> 1;
    end
  end

  // Slot s counts rows from the oldest, so the flat index of a symbol is
  // s·LANES + lane and the output row starts at HISTORY·LANES.
  wire [SLOTS-1:0] start_slot;
  // Padded to a power of two so that every index reads a defined value.
  wire [FLAT_SPAN*ACC_W-1:0] sum_flat[0:POLS-1];
  wire [FLAT_SPAN*ACC_W-1:0] unwrap_flat[0:POLS-1];

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      if (slot == SLOTS - 1) begin : g_new
        assign start_slot[slot] = arrive_start;
      end else begin : g_old
        assign start_slot[slot] = start_buf_reg[SLOTS-1-slot];
      end
      for (pol = 0; pol < POLS; pol = pol + 1) begin : g_pol
        if (slot == SLOTS - 1) begin : g_new_row
          assign sum_flat[pol][slot*ROW_ACC_W+:ROW_ACC_W] = new_sum[pol];
          assign unwrap_flat[pol][slot*ROW_ACC_W+:ROW_ACC_W] = new_unwrapped[pol];
        end else begin : g_old_row
          assign sum_flat[pol][slot*ROW_ACC_W+:ROW_ACC_W] = sum_buf[pol][SLOTS-1-slot];
          assign unwrap_flat[pol][slot*ROW_ACC_W+:ROW_ACC_W] = unwrap_buf[pol][SLOTS-1-slot];
        end
      end
    end
    if (FLAT_SPAN > FLAT) begin : g_pad
      for (pol = 0; pol < POLS; pol = pol + 1) begin : g_pad_pol
        assign sum_flat[pol][FLAT_SPAN*ACC_W-1:FLAT*ACC_W] = {((FLAT_SPAN - FLAT) * ACC_W) {1'b0}};
        assign unwrap_flat[pol][FLAT_SPAN*ACC_W-1:FLAT*ACC_W] = {((FLAT_SPAN - FLAT) * ACC_W) {1'b0}};
      end
    end
  endgenerate

  // First row of a later generation ahead of the output row, and the latest
  // generation start at or before it.
  reg found_back;
  reg found_front;
  reg [FLAT_W-1:0] back_index;
  reg [FLAT_W-1:0] front_index;
  integer slot_index;
  /* verilator lint_off UNUSEDSIGNAL */
  integer flat_index;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    found_back  = 1'b0;
    back_index  = {FLAT_W{1'b0}};
    found_front = 1'b0;
    front_index = {FLAT_W{1'b0}};
    flat_index  = 0;
    for (slot_index = SLOTS - 1; slot_index > HISTORY; slot_index = slot_index - 1) begin
      if (start_slot[slot_index]) begin
        found_back = 1'b1;
        flat_index = slot_index * LANES - 1;
        back_index = flat_index[FLAT_W-1:0];
      end
    end
    for (slot_index = 0; slot_index <= HISTORY; slot_index = slot_index + 1) begin
      if (start_slot[slot_index]) begin
        found_front = 1'b1;
        flat_index  = slot_index * LANES;
        front_index = flat_index[FLAT_W-1:0];
      end
    end
  end

  reg s8_valid_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      s8_valid_reg <= 1'b0;
    end else begin
      s8_valid_reg <= arrive && occupied_reg[AHEAD];
    end
  end

  reg [  5*LANES-1:0] s8_length_reg;
  reg [ 16*LANES-1:0] s8_recip_reg;
  reg [  2*LANES-1:0] s8_format_reg;
  // The lane epochs are used up in stage 8.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PAYLOAD_W-1:0] s8_payload_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    s8_length_reg  <= lane_length;
    s8_recip_reg   <= lane_recip;
    s8_format_reg  <= lane_format;
    s8_payload_reg <= out_payload;
  end

  // ==========================================================================
  // Row context through stages 9 to 12
  // ==========================================================================
  localparam PAYLOAD_PHASE_LSB = REG_BUNDLE_W + 24 + `PKD_TAG_W;
  localparam PAYLOAD_DATA_LSB = PAYLOAD_PHASE_LSB + 32 * LANES;

  reg [16*LANES-1:0] s9_recip_reg;
  reg [16*LANES-1:0] s10_recip_reg;
  reg [32*LANES-1:0] s9_phase_reg;
  reg [32*LANES-1:0] s10_phase_reg;
  reg [32*LANES-1:0] s11_phase_reg;
  reg [48*LANES-1:0] s9_data_reg;
  reg [48*LANES-1:0] s10_data_reg;
  reg [48*LANES-1:0] s11_data_reg;
  reg [48*LANES-1:0] s12_data_reg;
  reg [ 2*LANES-1:0] s9_format_reg;
  reg [ 2*LANES-1:0] s10_format_reg;
  reg [ 2*LANES-1:0] s11_format_reg;
  reg [ 2*LANES-1:0] s12_format_reg;

  always @(posedge clk) begin
    s9_recip_reg   <= s8_recip_reg;
    s10_recip_reg  <= s9_recip_reg;
    s9_phase_reg   <= s8_payload_reg[PAYLOAD_PHASE_LSB+:32*LANES];
    s10_phase_reg  <= s9_phase_reg;
    s11_phase_reg  <= s10_phase_reg;
    s9_data_reg    <= s8_payload_reg[PAYLOAD_DATA_LSB+:48*LANES];
    s10_data_reg   <= s9_data_reg;
    s11_data_reg   <= s10_data_reg;
    s12_data_reg   <= s11_data_reg;
    s9_format_reg  <= s8_format_reg;
    s10_format_reg <= s9_format_reg;
    s11_format_reg <= s10_format_reg;
    s12_format_reg <= s11_format_reg;
  end

  // Tag, LLR scale and valid from stage 8 to the outputs
  reg [TAIL_STAGES-1:0] tail_valid_reg;
  reg [ROW_W-1:0] tail_row_reg[0:TAIL_STAGES-1];

  always @(posedge clk) begin
    if (!aresetn) begin
      tail_valid_reg <= {TAIL_STAGES{1'b0}};
    end else begin
      tail_valid_reg <= {tail_valid_reg[TAIL_STAGES-2:0], s8_valid_reg};
    end
  end

  always @(posedge clk) begin
    tail_row_reg[0] <= s8_payload_reg[ROW_W-1:0];
    for (stage = 1; stage < TAIL_STAGES; stage = stage + 1) begin
      tail_row_reg[stage] <= tail_row_reg[stage-1];
    end
  end

  // ==========================================================================
  // Stages 8 to 12 per lane and polarization
  // ==========================================================================
  wire [PHASE_W-1:0] final_phase[0:POLS-1][0:LANES-1];
  wire [PHASE_W-1:0] final_neg_phase[0:POLS-1][0:LANES-1];

  genvar lane;
  generate
    for (pol = 0; pol < POLS; pol = pol + 1) begin : g_win_pol
      // Boundary values shared by the lanes of the row
      reg [ACC_W-1:0] edge_back_sum_reg;
      reg [ACC_W-1:0] edge_back_unwrap_reg;
      reg [ACC_W-1:0] edge_front_sum_reg;
      reg [ACC_W-1:0] edge_front_unwrap_reg;

      always @(posedge clk) begin
        edge_back_sum_reg     <= sum_flat[pol][back_index*ACC_W+:ACC_W];
        edge_back_unwrap_reg  <= unwrap_flat[pol][back_index*ACC_W+:ACC_W];
        edge_front_sum_reg    <= sum_flat[pol][front_index*ACC_W+:ACC_W];
        edge_front_unwrap_reg <= unwrap_flat[pol][front_index*ACC_W+:ACC_W];
      end

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_win_lane
        localparam integer SELF_INT = HISTORY * LANES + lane;
        localparam [FLAT_W-1:0] SELF = SELF_INT[FLAT_W-1:0];

        wire [FLAT_W-1:0] high_index = SELF + lane_lead[5*lane+:5];
        wire [FLAT_W-1:0] low_index = SELF - lane_lag[5*lane+:5] - 1'b1;
        wire use_back = found_back && (high_index > back_index);
        wire use_front = found_front && (low_index < front_index);
        // Both distances are at most 16 when they are used.
        /* verilator lint_off UNUSEDSIGNAL */
        wire [FLAT_W-1:0] back_distance = high_index - back_index;
        wire [FLAT_W-1:0] front_distance = front_index - low_index;
        /* verilator lint_on UNUSEDSIGNAL */

        reg [ACC_W-1:0] s8_high_reg;
        reg [ACC_W-1:0] s8_low_reg;
        reg [ACC_W-1:0] s8_self_reg;
        reg s8_use_back_reg;
        reg s8_use_front_reg;
        reg [4:0] s8_back_distance_reg;
        reg [4:0] s8_front_distance_reg;

        always @(posedge clk) begin
          s8_high_reg           <= sum_flat[pol][high_index*ACC_W+:ACC_W];
          s8_low_reg            <= sum_flat[pol][low_index*ACC_W+:ACC_W];
          s8_self_reg           <= unwrap_flat[pol][SELF*ACC_W+:ACC_W];
          s8_use_back_reg       <= use_back;
          s8_use_front_reg      <= use_front;
          s8_back_distance_reg  <= back_distance[4:0];
          s8_front_distance_reg <= front_distance[4:0];
        end

        // Stage 9: generation extensions and Lm·ψ
        reg [ACC_W-1:0] s9_back_reg;
        reg [ACC_W-1:0] s9_front_reg;
        reg [ACC_W-1:0] s9_scaled_self_reg;
        reg [ACC_W-1:0] s9_high_reg;
        reg [ACC_W-1:0] s9_low_reg;
        reg s9_use_back_reg;
        reg s9_use_front_reg;

        always @(posedge clk) begin
          s9_back_reg        <= edge_back_sum_reg + s8_back_distance_reg * edge_back_unwrap_reg;
          s9_front_reg       <= edge_front_sum_reg - s8_front_distance_reg * edge_front_unwrap_reg;
          s9_scaled_self_reg <= s8_length_reg[5*lane+:5] * s8_self_reg;
          s9_high_reg        <= s8_high_reg;
          s9_low_reg         <= s8_low_reg;
          s9_use_back_reg    <= s8_use_back_reg;
          s9_use_front_reg   <= s8_use_front_reg;
        end

        // Stage 10: sum of ψ − ψs over the window
        wire [ACC_W-1:0] high_sum = s9_use_back_reg ? s9_back_reg : s9_high_reg;
        wire [ACC_W-1:0] low_sum = s9_use_front_reg ? s9_front_reg : s9_low_reg;

        reg  [ACC_W-1:0] s10_spread_reg;

        always @(posedge clk) begin
          s10_spread_reg <= high_sum - low_sum - s9_scaled_self_reg;
        end

        // Stage 11: partial products of R/Lm
        wire signed [11:0] spread_high = s10_spread_reg[ACC_W-1:12];
        wire [11:0] spread_low = s10_spread_reg[11:0];
        wire [15:0] recip = s10_recip_reg[16*lane+:16];
        wire signed [16:0] recip_signed = {1'b0, recip};

        reg signed [28:0] s11_high_reg;
        reg [27:0] s11_low_reg;

        always @(posedge clk) begin
          s11_high_reg <= spread_high * recip_signed;
          s11_low_reg  <= spread_low * recip;
        end

        // Stage 12: final phase and its negation
        /* verilator lint_off UNUSEDSIGNAL */
        wire [40:0] offset_full = {s11_high_reg, 12'd0} + {13'd0, s11_low_reg} + 41'h8000;
        /* verilator lint_on UNUSEDSIGNAL */
        wire [PHASE_W-1:0] offset = offset_full[16+:PHASE_W];
        wire [PHASE_W-1:0] own_phase = s11_phase_reg[(pol*LANES+lane)*PHASE_W+:PHASE_W];

        reg [PHASE_W-1:0] s12_phase_reg;
        reg [PHASE_W-1:0] s12_neg_phase_reg;

        always @(posedge clk) begin
          s12_phase_reg     <= own_phase + offset;
          s12_neg_phase_reg <= ~own_phase + ~offset + 16'd2;
        end

        assign final_phase[pol][lane] = s12_phase_reg;
        assign final_neg_phase[pol][lane] = s12_neg_phase_reg;
      end
    end
  endgenerate

  // ==========================================================================
  // Stages 13 to 18: derotation and decisions
  // ==========================================================================
  reg [PHASE_W-1:0] phase_delay_reg[0:SLICE_STAGES-1][0:POLS-1][0:LANES-1];

  always @(posedge clk) begin
    for (pol_index = 0; pol_index < POLS; pol_index = pol_index + 1) begin
      for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
        phase_delay_reg[0][pol_index][lane_index] <= final_phase[pol_index][lane_index];
        for (stage = 1; stage < SLICE_STAGES; stage = stage + 1) begin
          phase_delay_reg[stage][pol_index][lane_index] <=
              phase_delay_reg[stage-1][pol_index][lane_index];
        end
      end
    end
  end

  generate
    for (pol = 0; pol < POLS; pol = pol + 1) begin : g_slice_pol
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_slice_lane
        localparam ELEMENT = pol * LANES + lane;

        pkd_phase_slice u_slice (
            .clk      (clk),
            .neg_phase(final_neg_phase[pol][lane]),
            .symbol   (s12_data_reg[ELEMENT*CPX_W+:CPX_W]),
            .format   (s12_format_reg[2*lane+:2]),
            .derotated(m_data[ELEMENT*CPX_W+:CPX_W]),
            .decision (m_decision[ELEMENT*CPX_W+:CPX_W])
        );

        assign m_phase[ELEMENT*PHASE_W+:PHASE_W] = phase_delay_reg[SLICE_STAGES-1][pol][lane];
      end
    end
  endgenerate

  // ==========================================================================
  // Outputs
  // ==========================================================================
  wire [ROW_W-1:0] out_row = tail_row_reg[TAIL_STAGES-1];

  assign m_valid = tail_valid_reg[TAIL_STAGES-1];
  assign m_tag = out_row[REG_BUNDLE_W+24+:`PKD_TAG_W];
  assign m_llr_scale = out_row[REG_BUNDLE_W+:24];

  // ==========================================================================
  // Decision-directed error
  // ==========================================================================
  pkd_phase_dd #(
      .LANES(LANES)
  ) u_dd (
      .clk            (clk),
      .aresetn        (aresetn),
      .s_valid        (m_valid),
      .s_data         (m_data),
      .s_decision     (m_decision),
      .s_phase        (m_phase),
      .s_tag          (m_tag),
      .s_reg_valid    (out_row[REG_BUNDLE_W-1]),
      .s_regressor    (out_row[`PKD_EQ_REG_W-1:0]),
      .s_reg_phase    (out_row[`PKD_EQ_REG_W+:16]),
      .sync_hypothesis(sync_hypothesis),
      .ref_scale      (dd_ref_scale),
      .m_dd_valid     (m_dd_valid),
      .m_dd_pilot     (m_dd_pilot),
      .m_dd_error     (m_dd_error),
      .m_dd_regressor (m_dd_regressor)
  );

endmodule
