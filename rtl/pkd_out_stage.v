// ============================================================================
// pkd_out_stage.v : superframe tracking, markers and cuts
// ============================================================================
`include "pkd_defines.vh"

module pkd_out_stage #(
    parameter LANES = 16
) (
    input  wire                           clk,
    input  wire                           aresetn,
    input  wire                           s_valid,
    input  wire [           80*LANES-1:0] s_data,
    input  wire [                   15:0] s_lane_valid,
    input  wire [                   15:0] s_train_mask,
    input  wire                           s_grid,
    input  wire [                    3:0] s_grid_lane,
    input  wire                           s_sf_start,
    input  wire [                    3:0] s_sf_lane,
    input  wire                           s_sync,
    input  wire [                    2:0] s_gen,
    input  wire [                    1:0] s_format,
    input  wire [                   15:0] s_length,
    input  wire                           out_enable,
    input  wire [                    2:0] lock_gen,
    input  wire [                    4:0] fifo_count,
    output wire                           fifo_valid,
    output wire [80*LANES+`PKD_TUSER_W:0] fifo_data,
    output wire                           sf_discard
);

  // --------------------------------------------------------------------------
  // Widths and constants
  // --------------------------------------------------------------------------
  localparam TDATA_W = 80 * LANES;
  localparam TUSER_W = `PKD_TUSER_W;
  localparam ENTRY_W = TDATA_W + TUSER_W + 1;
  localparam LANE_DATA_W = 8 * `PKD_LLR_W;
  localparam MASK_W = `PKD_MAX_LANES;
  localparam LANE_W = `PKD_LANE_W;
  localparam GEN_W = `PKD_GEN_W;
  localparam POS_W = 18;
  localparam TRAIN_LEN = `PKD_TRAIN_LEN;
  localparam COUNT_W = 5;
  localparam OWED_W = 32;

  // The last entry is kept for the beat that ends a cut superframe.
  localparam [COUNT_W-1:0] ROW_SPACE_LIMIT = 5'd14;
  localparam [COUNT_W-1:0] DISCARD_SPACE_LIMIT = 5'd15;

  localparam signed [POS_W-1:0] LANES_POS = LANES[POS_W-1:0];
  localparam signed [POS_W-1:0] PAYLOAD_START = TRAIN_LEN;

  // --------------------------------------------------------------------------
  // Superframe state
  // --------------------------------------------------------------------------
  // low and high are the lane offsets of positions 64 and L - 1 in the next
  // row, so lane l holds payload when low <= l <= high.
  reg                     open_reg;
  reg        [ GEN_W-1:0] sf_gen_reg;
  reg        [       1:0] sf_format_reg;
  reg signed [ POS_W-1:0] low_reg;
  reg signed [ POS_W-1:0] high_reg;

  // --------------------------------------------------------------------------
  // Row markers
  // --------------------------------------------------------------------------
  reg        [MASK_W-1:0] payload;

  reg signed [ POS_W-1:0] lane_position;

  integer                 lane_index;

  always @* begin
    payload = {MASK_W{1'b0}};
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      lane_position = lane_index[POS_W-1:0];
      payload[lane_index] = (low_reg <= lane_position) && (high_reg >= lane_position) &&
          s_lane_valid[lane_index] && !s_train_mask[lane_index];
    end
  end

  wire [MASK_W-1:0] grid_onehot = {{(MASK_W - 1) {1'b0}}, s_grid} << s_grid_lane;
  wire [MASK_W-1:0] pilot = payload & grid_onehot;
  wire ends_here = (high_reg < LANES_POS);
  wire start_here = (low_reg >= 0) && (low_reg < LANES_POS);
  wire [LANE_W-1:0] start_lane = start_here ? low_reg[LANE_W-1:0] : {LANE_W{1'b0}};
  wire needs_write = (|payload) || ends_here;

  // A superframe start must follow the open one's last symbol directly.
  wire start_follows = ends_here && (s_sf_lane != {LANE_W{1'b0}}) &&
      (high_reg[LANE_W-1:0] == s_sf_lane - 1'b1);

  // --------------------------------------------------------------------------
  // Decisions
  // --------------------------------------------------------------------------
  wire lock_kept = out_enable && (lock_gen == sf_gen_reg);
  wire row_in_lock = s_sync && (s_gen == sf_gen_reg);
  wire row_no_space = needs_write && (fifo_count > ROW_SPACE_LIMIT);
  wire row_breaks = !row_in_lock || (s_sf_start && !start_follows) || row_no_space;

  wire cut = open_reg && (!lock_kept || (s_valid && row_breaks));
  wire write_row = open_reg && s_valid && !cut && needs_write;
  wire close_row = open_reg && s_valid && !cut && ends_here;

  // --------------------------------------------------------------------------
  // Discard beats owed
  // --------------------------------------------------------------------------
  // Every due start that does not open owes one discard beat, which is
  // written while the stage is idle and the FIFO has an entry left. No
  // superframe is open while a beat is owed.
  reg [OWED_W-1:0] owed_reg;
  reg [1:0] owed_format_reg;

  wire owed_any = (owed_reg != {OWED_W{1'b0}});
  wire owed_last = (owed_reg == {{(OWED_W - 1) {1'b0}}, 1'b1});
  wire owed_write = !open_reg && owed_any && (fifo_count <= DISCARD_SPACE_LIMIT);
  wire owed_clear = !owed_any || (owed_last && owed_write);

  wire [COUNT_W-1:0] count_after = fifo_count + {{(COUNT_W - 1) {1'b0}}, write_row || owed_write};
  wire start_due = s_valid && s_sf_start && s_sync && (s_gen == lock_gen) && out_enable;
  wire open_row = start_due && !cut && (!open_reg || close_row) && owed_clear &&
      (count_after <= ROW_SPACE_LIMIT);
  wire start_lost = start_due && !open_row;

  always @(posedge clk) begin
    if (!aresetn) begin
      owed_reg        <= {OWED_W{1'b0}};
      owed_format_reg <= 2'd0;
    end else begin
      if (start_lost && !owed_write) begin
        if (owed_reg != {OWED_W{1'b1}}) begin
          owed_reg <= owed_reg + 1'b1;
        end
      end else if (owed_write && !start_lost) begin
        owed_reg <= owed_reg - 1'b1;
      end
      if (start_lost) begin
        owed_format_reg <= s_format;
      end
    end
  end

  // --------------------------------------------------------------------------
  // State update
  // --------------------------------------------------------------------------
  wire signed [POS_W-1:0] start_offset = {{(POS_W - LANE_W) {1'b0}}, s_sf_lane};
  wire signed [POS_W-1:0] length_pos = {{(POS_W - 16) {1'b0}}, s_length};

  always @(posedge clk) begin
    if (!aresetn) begin
      open_reg      <= 1'b0;
      sf_gen_reg    <= {GEN_W{1'b0}};
      sf_format_reg <= 2'd0;
      low_reg       <= {POS_W{1'b0}};
      high_reg      <= {POS_W{1'b0}};
    end else if (cut) begin
      open_reg <= 1'b0;
    end else if (open_row) begin
      open_reg      <= 1'b1;
      sf_gen_reg    <= s_gen;
      sf_format_reg <= s_format;
      low_reg       <= PAYLOAD_START + start_offset - LANES_POS;
      high_reg      <= length_pos - 1'b1 + start_offset - LANES_POS;
    end else if (close_row) begin
      open_reg <= 1'b0;
    end else if (open_reg && s_valid) begin
      low_reg  <= low_reg - LANES_POS;
      high_reg <= high_reg - LANES_POS;
    end
  end

  // --------------------------------------------------------------------------
  // FIFO entry
  // --------------------------------------------------------------------------
  reg [TDATA_W-1:0] row_tdata;

  always @* begin
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      row_tdata[lane_index*LANE_DATA_W+:LANE_DATA_W] =
          payload[lane_index] ? s_data[lane_index*LANE_DATA_W+:LANE_DATA_W] :
          {LANE_DATA_W{1'b0}};
      row_tdata[(LANES+lane_index)*LANE_DATA_W+:LANE_DATA_W] =
          payload[lane_index] ? s_data[(LANES+lane_index)*LANE_DATA_W+:LANE_DATA_W] :
          {LANE_DATA_W{1'b0}};
    end
  end

  reg [TUSER_W-1:0] row_tuser;
  reg [TUSER_W-1:0] discard_tuser;

  always @* begin
    row_tuser                         = {TUSER_W{1'b0}};
    row_tuser[`PKD_TUSER_LANE_VALID]  = payload;
    row_tuser[`PKD_TUSER_PILOT]       = pilot;
    row_tuser[`PKD_TUSER_SF_START]    = start_here;
    row_tuser[`PKD_TUSER_SF_LANE]     = start_lane;
    row_tuser[`PKD_TUSER_FORMAT]      = sf_format_reg;

    discard_tuser                     = {TUSER_W{1'b0}};
    discard_tuser[`PKD_TUSER_FORMAT]  = cut ? sf_format_reg : owed_format_reg;
    discard_tuser[`PKD_TUSER_DISCARD] = 1'b1;
  end

  wire               discard_write = cut || owed_write;
  wire [ENTRY_W-1:0] row_entry = {ends_here, row_tuser, row_tdata};
  wire [ENTRY_W-1:0] discard_entry = {1'b1, discard_tuser, {TDATA_W{1'b0}}};

  reg                sf_discard_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      sf_discard_reg <= 1'b0;
    end else begin
      sf_discard_reg <= discard_write;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign fifo_valid = write_row || discard_write;
  assign fifo_data  = discard_write ? discard_entry : row_entry;
  assign sf_discard = sf_discard_reg;

endmodule
