// ============================================================================
// pkd_kalman_pilots.v : pilot register and window launch queue
// ============================================================================
`include "pkd_defines.vh"

module pkd_kalman_pilots (
    input  wire                   clk,
    input  wire                   aresetn,
    input  wire                   pilot_take,
    input  wire [           15:0] pilot_phase_x,
    input  wire [           15:0] pilot_phase_y,
    input  wire [`PKD_BSEQ_W-1:0] pilot_block_seq,
    input  wire                   pilot_epoch,
    input  wire [            1:0] pilot_slot,
    input  wire [            2:0] pilot_k,
    input  wire [ `PKD_GEN_W-1:0] lock_gen,
    output wire                   win_valid,
    output wire [          127:0] win_phase_x,
    output wire [          127:0] win_phase_y,
    output wire [           15:0] win_first_x,
    output wire [           15:0] win_first_y,
    output wire [            1:0] win_slot,
    output wire [            2:0] win_k,
    output wire [`PKD_BSEQ_W-1:0] win_block_seq,
    output wire                   win_epoch,
    output wire [ `PKD_GEN_W-1:0] win_gen,
    output wire [            4:0] pilot_avail,
    output wire [            3:0] slot_used
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam DEPTH = 16;
  localparam INDEX_W = 4;
  localparam AVAIL_W = 5;
  localparam LAG_W = 2;
  localparam PHASE_W = `PKD_PHASE_W;
  localparam BSEQ_W = `PKD_BSEQ_W;
  localparam GEN_W = `PKD_GEN_W;
  localparam SLOTS = 4;
  localparam SLOT_W = 2;
  localparam K_W = 3;
  localparam POSITIONS = 8;
  localparam [LAG_W-1:0] LAG_MAX = 2'd3;

  // ==========================================================================
  // Pilot entries
  // ==========================================================================
  reg [PHASE_W-1:0] entry_phase_x[0:DEPTH-1];
  reg [PHASE_W-1:0] entry_phase_y[0:DEPTH-1];
  reg entry_epoch[0:DEPTH-1];
  reg [SLOT_W-1:0] entry_slot[0:DEPTH-1];
  reg [K_W-1:0] entry_k[0:DEPTH-1];
  reg [DEPTH-1:0] entry_valid_reg;
  reg [DEPTH-1:0] entry_valid_next;

  // ==========================================================================
  // Queue state
  // ==========================================================================
  reg started_reg;
  reg started_next;
  reg [BSEQ_W-1:0] last_seq_reg;
  reg [BSEQ_W-1:0] last_seq_next;
  reg [BSEQ_W-1:0] head_seq_reg;
  reg [BSEQ_W-1:0] head_seq_next;
  reg [AVAIL_W-1:0] avail_reg;
  reg [AVAIL_W-1:0] avail_next;
  reg [LAG_W-1:0] lag_reg;
  reg [LAG_W-1:0] lag_next;
  reg [GEN_W-1:0] gen_reg;

  // launch stage
  reg launch_valid_reg;
  reg [INDEX_W-1:0] launch_base_reg;
  reg [INDEX_W-1:0] launch_first_reg;
  reg [SLOT_W-1:0] launch_slot_reg;
  reg [K_W-1:0] launch_k_reg;
  reg [BSEQ_W-1:0] launch_seq_reg;
  reg launch_epoch_reg;
  reg [GEN_W-1:0] launch_gen_reg;

  // select stage
  reg win_valid_reg;
  reg [POSITIONS*PHASE_W-1:0] win_phase_x_reg;
  reg [POSITIONS*PHASE_W-1:0] win_phase_y_reg;
  reg [PHASE_W-1:0] win_first_x_reg;
  reg [PHASE_W-1:0] win_first_y_reg;
  reg [SLOT_W-1:0] win_slot_reg;
  reg [K_W-1:0] win_k_reg;
  reg [BSEQ_W-1:0] win_seq_reg;
  reg win_epoch_reg;
  reg [GEN_W-1:0] win_gen_reg;

  // ==========================================================================
  // Launch decision
  // ==========================================================================
  wire [INDEX_W-1:0] head_index = head_seq_reg[INDEX_W-1:0];
  wire [K_W-1:0] head_k = entry_k[head_index];
  wire [AVAIL_W-1:0] head_k_wide = {2'b00, head_k};
  wire [K_W-1:0] head_k_less = head_k - 1'b1;

  wire flush = (lock_gen != gen_reg);
  wire restart = pilot_take && (flush || !started_reg || pilot_block_seq != last_seq_reg + 1'b1);
  wire head_present = started_reg && (avail_reg != {AVAIL_W{1'b0}});
  wire head_short = ({1'b0, lag_reg} < head_k_less);
  wire skip = head_present && head_short;
  wire launch = head_present && !head_short && (avail_reg > head_k_wide);
  wire advance = (skip || launch) && !restart && !flush;

  // entry that the window no longer needs once the head moves on
  wire [INDEX_W-1:0] retire_index = head_index - {{(INDEX_W - LAG_W) {1'b0}}, LAG_MAX};
  wire [INDEX_W-1:0] write_index = pilot_block_seq[INDEX_W-1:0];

  always @* begin
    started_next = started_reg;
    last_seq_next = last_seq_reg;
    head_seq_next = head_seq_reg;
    avail_next = avail_reg;
    lag_next = lag_reg;
    entry_valid_next = entry_valid_reg;

    if (advance) begin
      head_seq_next = head_seq_reg + 1'b1;
      avail_next = avail_reg - 1'b1;
      lag_next = (lag_reg == LAG_MAX) ? LAG_MAX : lag_reg + 1'b1;
      entry_valid_next[retire_index] = 1'b0;
    end

    if (flush) begin
      started_next = 1'b0;
      avail_next = {AVAIL_W{1'b0}};
      lag_next = {LAG_W{1'b0}};
      entry_valid_next = {DEPTH{1'b0}};
    end

    if (restart) begin
      started_next = 1'b1;
      last_seq_next = pilot_block_seq;
      head_seq_next = pilot_block_seq;
      avail_next = {{(AVAIL_W - 1) {1'b0}}, 1'b1};
      lag_next = {LAG_W{1'b0}};
      entry_valid_next = {DEPTH{1'b0}};
      entry_valid_next[write_index] = 1'b1;
    end else if (pilot_take) begin
      last_seq_next = pilot_block_seq;
      avail_next = avail_next + 1'b1;
      entry_valid_next[write_index] = 1'b1;
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================
  always @(posedge clk) begin
    if (!aresetn) begin
      started_reg <= 1'b0;
      last_seq_reg <= {BSEQ_W{1'b0}};
      head_seq_reg <= {BSEQ_W{1'b0}};
      avail_reg <= {AVAIL_W{1'b0}};
      lag_reg <= {LAG_W{1'b0}};
      entry_valid_reg <= {DEPTH{1'b0}};
      gen_reg <= {GEN_W{1'b0}};
      launch_valid_reg <= 1'b0;
      win_valid_reg <= 1'b0;
    end else begin
      started_reg <= started_next;
      last_seq_reg <= last_seq_next;
      head_seq_reg <= head_seq_next;
      avail_reg <= avail_next;
      lag_reg <= lag_next;
      entry_valid_reg <= entry_valid_next;
      gen_reg <= lock_gen;
      launch_valid_reg <= launch && advance;
      win_valid_reg <= launch_valid_reg && !flush;
    end
  end

  // pilot write
  always @(posedge clk) begin
    if (pilot_take) begin
      entry_phase_x[write_index] <= pilot_phase_x;
      entry_phase_y[write_index] <= pilot_phase_y;
      entry_epoch[write_index]   <= pilot_epoch;
      entry_slot[write_index]    <= pilot_slot;
      entry_k[write_index]       <= pilot_k;
    end
  end

  // window position j holds pilot head + K - 8 + j
  always @(posedge clk) begin
    launch_base_reg  <= head_index + {1'b0, head_k} - POSITIONS[INDEX_W-1:0];
    launch_first_reg <= head_index - {1'b0, head_k_less};
    launch_slot_reg  <= entry_slot[head_index];
    launch_k_reg     <= head_k;
    launch_seq_reg   <= head_seq_reg;
    launch_epoch_reg <= entry_epoch[head_index];
    launch_gen_reg   <= gen_reg;
  end

  // ==========================================================================
  // Window select
  // ==========================================================================
  integer                         position;
  reg     [          INDEX_W-1:0] read_index;
  reg     [POSITIONS*PHASE_W-1:0] select_phase_x;
  reg     [POSITIONS*PHASE_W-1:0] select_phase_y;

  always @* begin
    read_index = {INDEX_W{1'b0}};
    for (position = 0; position < POSITIONS; position = position + 1) begin
      read_index = launch_base_reg + position[INDEX_W-1:0] + 1'b1;
      select_phase_x[position*PHASE_W+:PHASE_W] = entry_phase_x[read_index];
      select_phase_y[position*PHASE_W+:PHASE_W] = entry_phase_y[read_index];
    end
  end

  always @(posedge clk) begin
    win_phase_x_reg <= select_phase_x;
    win_phase_y_reg <= select_phase_y;
    win_first_x_reg <= entry_phase_x[launch_first_reg];
    win_first_y_reg <= entry_phase_y[launch_first_reg];
    win_slot_reg    <= launch_slot_reg;
    win_k_reg       <= launch_k_reg;
    win_seq_reg     <= launch_seq_reg;
    win_epoch_reg   <= launch_epoch_reg;
    win_gen_reg     <= launch_gen_reg;
  end

  // ==========================================================================
  // Slots held by pilots and launch stages
  // ==========================================================================
  reg [SLOTS-1:0] used_mask;
  integer entry;

  always @* begin
    used_mask = {SLOTS{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (entry_valid_reg[entry]) begin
        used_mask[entry_slot[entry]] = 1'b1;
      end
    end
    if (launch_valid_reg) begin
      used_mask[launch_slot_reg] = 1'b1;
    end
    if (win_valid_reg) begin
      used_mask[win_slot_reg] = 1'b1;
    end
  end

  assign win_valid = win_valid_reg;
  assign win_phase_x = win_phase_x_reg;
  assign win_phase_y = win_phase_y_reg;
  assign win_first_x = win_first_x_reg;
  assign win_first_y = win_first_y_reg;
  assign win_slot = win_slot_reg;
  assign win_k = win_k_reg;
  assign win_block_seq = win_seq_reg;
  assign win_epoch = win_epoch_reg;
  assign win_gen = win_gen_reg;
  assign pilot_avail = avail_reg;
  assign slot_used = used_mask;

endmodule
