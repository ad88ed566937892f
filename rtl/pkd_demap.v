// ============================================================================
// pkd_demap.v : max-log demapper and output stage
// ============================================================================
`include "pkd_defines.vh"

module pkd_demap #(
    parameter LANES = 16
) (
    input  wire                    clk,
    input  wire                    aresetn,
    input  wire                    s_valid,
    input  wire [    48*LANES-1:0] s_data,
    // Only the tag fields that the output stage needs are read, the low
    // scale bits are below the LLR step and a bank is read for its format,
    // M and P.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `PKD_TAG_W-1:0] s_tag,
    input  wire [            23:0] s_llr_scale,
    input  wire [  `PKD_CFG_W-1:0] cfg_bank0,
    input  wire [  `PKD_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [    48*LANES-1:0] s_decision,
    input  wire                    out_enable,
    input  wire [             2:0] lock_gen,
    input  wire [             3:0] mon_avg_log2,
    output wire [    80*LANES-1:0] m_axis_tdata,
    output wire [`PKD_TUSER_W-1:0] m_axis_tuser,
    output wire                    m_axis_tlast,
    output wire                    m_axis_tvalid,
    input  wire                    m_axis_tready,
    output wire                    out_epoch,
    output wire                    sf_discard,
    output wire                    sf_sent,
    output wire [             1:0] pilot_slip,
    output wire [            31:0] mon_snr,
    output wire [            31:0] mon_evm_pilot,
    output wire [            31:0] mon_evm_data,
    output wire [            15:0] mon_count,
    output wire [            23:0] n0_estimate,
    output wire                    n0_estimate_valid,
    output wire                    n0_update,
    output wire [            23:0] n0_update_value,
    output wire [ `PKD_BSEQ_W-1:0] n0_update_block,
    output wire [  `PKD_GEN_W-1:0] n0_update_gen
);

  // --------------------------------------------------------------------------
  // Widths and constants
  // --------------------------------------------------------------------------
  localparam SYM_W = `PKD_SYM_W;
  localparam LLR_W = `PKD_LLR_W;
  localparam DIM_LLR_W = 4 * LLR_W;
  localparam LANE_DATA_W = 8 * LLR_W;
  localparam TDATA_W = 80 * LANES;
  localparam TUSER_W = `PKD_TUSER_W;
  localparam ENTRY_W = TDATA_W + TUSER_W + 1;
  localparam MASK_W = `PKD_MAX_LANES;
  localparam LANE_W = `PKD_LANE_W;
  localparam GEN_W = `PKD_GEN_W;
  localparam LENGTH_W = 16;
  localparam SCALE_W = 19;
  localparam S_W = 20;
  localparam MAG_W = 12;

  // Stages from the input register to the output stage decision
  localparam LLR_LATENCY = 8;
  localparam SCALE_DELAY = 6;

  // Tag fields carried to the output stage
  localparam CARRY_W = 2 * MASK_W + 1 + LANE_W + 1 + LANE_W + 1 + GEN_W + 2 + LENGTH_W;

  // --------------------------------------------------------------------------
  // Superframe length of each bank
  // --------------------------------------------------------------------------
  // L only matters at a superframe start, long after its bank was written,
  // so the product is registered.
  reg [LENGTH_W-1:0] length_bank0_reg;
  reg [LENGTH_W-1:0] length_bank1_reg;

  // An accepted bank never has L above 32,768, so the top bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [20:0] length_bank0 = cfg_bank0[`PKD_CFG_M] * cfg_bank0[`PKD_CFG_P];
  wire [20:0] length_bank1 = cfg_bank1[`PKD_CFG_M] * cfg_bank1[`PKD_CFG_P];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    length_bank0_reg <= length_bank0[LENGTH_W-1:0];
    length_bank1_reg <= length_bank1[LENGTH_W-1:0];
  end

  // --------------------------------------------------------------------------
  // Epoch of each lane
  // --------------------------------------------------------------------------
  // Lanes before the superframe start in the start row belong to the
  // superframe before, so they keep the epoch of the row before. The first row
  // after reset or of a new lock generation has no row before.
  reg                  out_epoch_reg;
  reg                  previous_valid_reg;
  reg [`PKD_GEN_W-1:0] previous_gen_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      out_epoch_reg      <= 1'b0;
      previous_valid_reg <= 1'b0;
      previous_gen_reg   <= {`PKD_GEN_W{1'b0}};
    end else if (s_valid) begin
      out_epoch_reg      <= s_tag[`PKD_TAG_EPOCH];
      previous_valid_reg <= 1'b1;
      previous_gen_reg   <= s_tag[`PKD_TAG_GEN];
    end
  end

  wire previous_known = previous_valid_reg && (previous_gen_reg == s_tag[`PKD_TAG_GEN]);

  wire row_epoch = s_tag[`PKD_TAG_EPOCH];
  wire [1:0] format_bank0 = cfg_bank0[`PKD_CFG_FORMAT];
  wire [1:0] format_bank1 = cfg_bank1[`PKD_CFG_FORMAT];
  wire [1:0] row_format = row_epoch ? format_bank1 : format_bank0;
  wire previous_epoch = previous_known ? out_epoch_reg : s_tag[`PKD_TAG_EPOCH];
  wire [1:0] previous_format = previous_epoch ? format_bank1 : format_bank0;
  wire [LENGTH_W-1:0] row_length = row_epoch ? length_bank1_reg : length_bank0_reg;

  // --------------------------------------------------------------------------
  // Row scale as a 16-bit mantissa and a shift
  // --------------------------------------------------------------------------
  // s = s_llr_scale / 16 takes up to 20 bits, sm = s >> h and h is at most 4.
  wire [S_W-1:0] scale_full = s_llr_scale[23:4];
  reg [2:0] scale_shift;
  // A normalized value leaves the top bits zero.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [S_W-1:0] scale_shifted;
  integer scale_bit;
  integer scale_value;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    scale_shift = 3'd0;
    scale_value = 0;
    for (scale_bit = 16; scale_bit < S_W; scale_bit = scale_bit + 1) begin
      if (scale_full[scale_bit]) begin
        scale_value = scale_bit - 15;
        scale_shift = scale_value[2:0];
      end
    end
    scale_shifted = scale_full >> scale_shift;
  end

  wire [SCALE_W-1:0] scale_normalized = {scale_shift, scale_shifted[15:0]};

  // --------------------------------------------------------------------------
  // Stage 1: input register
  // --------------------------------------------------------------------------
  reg in_valid_reg;
  reg [SCALE_W-1:0] in_scale_reg;
  reg [CARRY_W-1:0] in_carry_reg;
  reg [2*LANES-1:0] in_format_reg;
  reg [4*LANES*MAG_W-1:0] in_magnitude_reg;
  reg [4*LANES-1:0] in_negative_reg;

  wire [CARRY_W-1:0] carry = {
    s_tag[`PKD_TAG_LANE_VALID],
    s_tag[`PKD_TAG_TRAIN_MASK],
    s_tag[`PKD_TAG_GRID],
    s_tag[`PKD_TAG_GRID_LANE],
    s_tag[`PKD_TAG_SF_START],
    s_tag[`PKD_TAG_SF_LANE],
    s_tag[`PKD_TAG_SYNC],
    s_tag[`PKD_TAG_GEN],
    row_format,
    row_length
  };

  // Component index is (pol * LANES + lane) * 2 + dim, with dim 0 for I.
  reg [2*LANES-1:0] lane_format;
  reg [4*LANES*MAG_W-1:0] magnitude;
  reg [4*LANES-1:0] negative;
  reg signed [SYM_W-1:0] component;

  integer lane_index;
  integer part_index;

  always @* begin
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      if (s_tag[`PKD_TAG_SF_START] && (lane_index < s_tag[`PKD_TAG_SF_LANE])) begin
        lane_format[2*lane_index+:2] = previous_format;
      end else begin
        lane_format[2*lane_index+:2] = row_format;
      end
    end

    for (part_index = 0; part_index < 4 * LANES; part_index = part_index + 1) begin
      component = s_data[part_index*SYM_W+:SYM_W];
      negative[part_index] = component[SYM_W-1];
      magnitude[part_index*MAG_W+:MAG_W] = component[SYM_W-1] ? -component : component;
    end
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    in_scale_reg     <= scale_normalized;
    in_carry_reg     <= carry;
    in_format_reg    <= lane_format;
    in_magnitude_reg <= magnitude;
    in_negative_reg  <= negative;
  end

  // --------------------------------------------------------------------------
  // Stage alignment
  // --------------------------------------------------------------------------
  reg [LLR_LATENCY-1:0] valid_pipe_reg;
  reg [CARRY_W-1:0] carry_pipe_reg[0:LLR_LATENCY-1];
  reg [2*LANES-1:0] format_pipe_reg[0:LLR_LATENCY-1];
  reg [SCALE_W-1:0] scale_pipe_reg[0:SCALE_DELAY-1];

  integer stage;

  always @(posedge clk) begin
    if (!aresetn) begin
      valid_pipe_reg <= {LLR_LATENCY{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LLR_LATENCY-2:0], in_valid_reg};
    end
  end

  always @(posedge clk) begin
    carry_pipe_reg[0]  <= in_carry_reg;
    format_pipe_reg[0] <= in_format_reg;
    for (stage = 1; stage < LLR_LATENCY; stage = stage + 1) begin
      carry_pipe_reg[stage]  <= carry_pipe_reg[stage-1];
      format_pipe_reg[stage] <= format_pipe_reg[stage-1];
    end

    scale_pipe_reg[0] <= in_scale_reg;
    for (stage = 1; stage < SCALE_DELAY; stage = stage + 1) begin
      scale_pipe_reg[stage] <= scale_pipe_reg[stage-1];
    end
  end

  // --------------------------------------------------------------------------
  // LLRs, one instance per dimension
  // --------------------------------------------------------------------------
  wire [4*LANES*DIM_LLR_W-1:0] dim_llr;

  genvar part;

  generate
    for (part = 0; part < 4 * LANES; part = part + 1) begin : g_dim
      pkd_demap_llr u_llr (
          .clk      (clk),
          .magnitude(in_magnitude_reg[part*MAG_W+:MAG_W]),
          .negative (in_negative_reg[part]),
          .format   (in_format_reg[2*((part/2)%LANES)+:2]),
          .scale    (scale_pipe_reg[SCALE_DELAY-1]),
          .llr      (dim_llr[part*DIM_LLR_W+:DIM_LLR_W])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Slot order
  // --------------------------------------------------------------------------
  // Label bits 0 to m - 1 come from I and m to 2m - 1 from Q.
  wire [2*LANES-1:0] stage_format = format_pipe_reg[LLR_LATENCY-1];
  reg [TDATA_W-1:0] slot_data;

  reg [DIM_LLR_W-1:0] llr_i;
  reg [DIM_LLR_W-1:0] llr_q;
  reg [LANE_DATA_W-1:0] lane_slots;

  integer pol_index;

  always @* begin
    for (pol_index = 0; pol_index < 2; pol_index = pol_index + 1) begin
      for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
        llr_i = dim_llr[((pol_index*LANES+lane_index)*2)*DIM_LLR_W+:DIM_LLR_W];
        llr_q = dim_llr[((pol_index*LANES+lane_index)*2+1)*DIM_LLR_W+:DIM_LLR_W];
        case (stage_format[2*lane_index+:2])
          `PKD_FMT_QPSK: begin
            lane_slots = {{(6 * LLR_W) {1'b0}}, llr_q[LLR_W-1:0], llr_i[LLR_W-1:0]};
          end
          `PKD_FMT_QAM16: begin
            lane_slots = {{(4 * LLR_W) {1'b0}}, llr_q[2*LLR_W-1:0], llr_i[2*LLR_W-1:0]};
          end
          `PKD_FMT_QAM64: begin
            lane_slots = {{(2 * LLR_W) {1'b0}}, llr_q[3*LLR_W-1:0], llr_i[3*LLR_W-1:0]};
          end
          default: begin
            lane_slots = {llr_q, llr_i};
          end
        endcase
        slot_data[(pol_index*LANES+lane_index)*LANE_DATA_W+:LANE_DATA_W] = lane_slots;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output stage
  // --------------------------------------------------------------------------
  wire [ CARRY_W-1:0] stage_carry = carry_pipe_reg[LLR_LATENCY-1];

  wire [  MASK_W-1:0] stage_lane_valid;
  wire [  MASK_W-1:0] stage_train_mask;
  wire                stage_grid;
  wire [  LANE_W-1:0] stage_grid_lane;
  wire                stage_sf_start;
  wire [  LANE_W-1:0] stage_sf_lane;
  wire                stage_sync;
  wire [   GEN_W-1:0] stage_gen;
  wire [         1:0] stage_row_format;
  wire [LENGTH_W-1:0] stage_length;

  assign {stage_lane_valid, stage_train_mask, stage_grid, stage_grid_lane, stage_sf_start,
          stage_sf_lane, stage_sync, stage_gen, stage_row_format, stage_length} = stage_carry;

  wire               fifo_valid;
  wire [ENTRY_W-1:0] fifo_data;
  wire [        4:0] fifo_count;
  wire               out_valid;
  wire [ENTRY_W-1:0] out_entry;

  pkd_out_stage #(
      .LANES(LANES)
  ) u_out_stage (
      .clk         (clk),
      .aresetn     (aresetn),
      .s_valid     (valid_pipe_reg[LLR_LATENCY-1]),
      .s_data      (slot_data),
      .s_lane_valid(stage_lane_valid),
      .s_train_mask(stage_train_mask),
      .s_grid      (stage_grid),
      .s_grid_lane (stage_grid_lane),
      .s_sf_start  (stage_sf_start),
      .s_sf_lane   (stage_sf_lane),
      .s_sync      (stage_sync),
      .s_gen       (stage_gen),
      .s_format    (stage_row_format),
      .s_length    (stage_length),
      .out_enable  (out_enable),
      .lock_gen    (lock_gen),
      .fifo_count  (fifo_count),
      .fifo_valid  (fifo_valid),
      .fifo_data   (fifo_data),
      .sf_discard  (sf_discard)
  );

  pkd_out_fifo #(
      .WIDTH(ENTRY_W)
  ) u_out_fifo (
      .clk    (clk),
      .aresetn(aresetn),
      .s_valid(fifo_valid),
      .s_data (fifo_data),
      .count  (fifo_count),
      .m_valid(out_valid),
      .m_data (out_entry),
      .m_ready(m_axis_tready)
  );

  // --------------------------------------------------------------------------
  // Superframes sent
  // --------------------------------------------------------------------------
  reg sf_sent_reg;

  wire out_discard = out_entry[TDATA_W+`PKD_TUSER_DISCARD];

  always @(posedge clk) begin
    if (!aresetn) begin
      sf_sent_reg <= 1'b0;
    end else begin
      sf_sent_reg <= m_axis_tvalid && m_axis_tready && out_entry[ENTRY_W-1] && !out_discard;
    end
  end

  // --------------------------------------------------------------------------
  // Monitors
  // --------------------------------------------------------------------------
  pkd_demap_mon #(
      .LANES(LANES)
  ) u_mon (
      .clk              (clk),
      .aresetn          (aresetn),
      .s_valid          (s_valid),
      .s_data           (s_data),
      .s_decision       (s_decision),
      .s_tag            (s_tag),
      .lock_gen         (lock_gen),
      .out_enable       (out_enable),
      .avg_log2         (mon_avg_log2),
      .pilot_slip       (pilot_slip),
      .mon_snr          (mon_snr),
      .mon_evm_pilot    (mon_evm_pilot),
      .mon_evm_data     (mon_evm_data),
      .mon_count        (mon_count),
      .n0_estimate      (n0_estimate),
      .n0_estimate_valid(n0_estimate_valid),
      .n0_update        (n0_update),
      .n0_update_value  (n0_update_value),
      .n0_update_block  (n0_update_block),
      .n0_update_gen    (n0_update_gen)
  );

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign sf_sent       = sf_sent_reg;
  assign m_axis_tdata  = out_entry[TDATA_W-1:0];
  // The FIFO resets at the next edge, so its valid is masked in the first cycle
  // of a reset. tuser and tlast are held low between beats, because the FIFO
  // entries are not reset and both must be known from reset on.
  assign m_axis_tvalid = out_valid & aresetn;
  assign m_axis_tuser  = m_axis_tvalid ? out_entry[TDATA_W+TUSER_W-1:TDATA_W] : {TUSER_W{1'b0}};
  assign m_axis_tlast  = m_axis_tvalid & out_entry[ENTRY_W-1];
  assign out_epoch     = out_epoch_reg;

endmodule
