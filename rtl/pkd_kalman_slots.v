// ============================================================================
// pkd_kalman_slots.v : gain slots, bank binding and N0 switch
// ============================================================================
`include "pkd_defines.vh"

module pkd_kalman_slots (
    input  wire                  clk,
    input  wire                  aresetn,
    input  wire                  pilot_take,
    input  wire [`PKD_BSEQ_W-1:0] pilot_block_seq,
    input  wire                  pilot_sf,
    input  wire                  pilot_epoch,
    input  wire [`PKD_CFG_W-1:0] cfg_bank0,
    input  wire [`PKD_CFG_W-1:0] cfg_bank1,
    input  wire                  commit_start,
    input  wire                  commit_bank,
    input  wire [          23:0] n0_default,
    input  wire                  n0_feedback,
    input  wire                  n0_update,
    input  wire [          23:0] n0_update_value,
    input  wire [`PKD_BSEQ_W-1:0] n0_update_block,
    input  wire [ `PKD_GEN_W-1:0] n0_update_gen,
    input  wire [ `PKD_GEN_W-1:0] lock_gen,
    input  wire [           3:0] slot_used,
    output wire [           1:0] pilot_slot,
    output wire [           2:0] pilot_k,
    output wire [         447:0] slot_fwd_gain,
    output wire [         191:0] slot_back_gain,
    output wire [          11:0] slot_back_on,
    output wire [4*`PKD_COEF_W-1:0] slot_coef,
    output wire                  slot_write,
    output wire [           1:0] slot_write_index,
    output wire [           3:0] slot_bound,
    output wire                  gains_busy
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam SLOTS = 4;
  localparam SLOT_W = 2;
  localparam FWD_W = 112;
  localparam BACK_W = 48;
  localparam ON_W = 3;
  localparam COEF_W = `PKD_COEF_W;
  localparam K_W = 3;
  localparam N0_W = 24;
  localparam P_W = 9;
  localparam BSEQ_W = `PKD_BSEQ_W;
  localparam POS_W = 20;
  localparam DIST_W = 14;
  // A programmed N0 counts from the pilot that starts its job, so 4,096
  // symbols are added for the engine's own 250 cycles.
  localparam [DIST_W-1:0] DEFAULT_SYMBOLS = 14'd12288;
  localparam [DIST_W-1:0] ESTIMATE_SYMBOLS = 14'd8192;

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg     [ SLOTS*FWD_W-1:0] fwd_gain_reg;
  reg     [SLOTS*BACK_W-1:0] back_gain_reg;
  reg     [  SLOTS*ON_W-1:0] back_on_reg;
  reg     [SLOTS*COEF_W-1:0] coef_reg;
  reg     [   SLOTS*K_W-1:0] k_reg;
  reg     [  SLOTS*N0_W-1:0] n0_reg;

  reg     [    2*SLOT_W-1:0] bank_slot_reg;
  reg     [    2*SLOT_W-1:0] bank_slot_next;
  reg     [             1:0] bank_bound_reg;
  reg     [             1:0] bank_bound_next;

  reg                        job_active_reg;
  reg                        job_active_next;
  reg                        job_n0_reg;
  reg                        job_n0_next;
  reg                        job_bank_reg;
  reg                        job_bank_next;
  reg     [      SLOT_W-1:0] job_slot_reg;
  reg     [      SLOT_W-1:0] job_slot_next;

  reg                        commit_wait_reg;
  reg                        commit_wait_next;
  reg                        commit_bank_reg;
  reg                        commit_bank_next;
  reg                        commit_live_reg;
  reg                        commit_live_next;
  reg     [        N0_W-1:0] commit_n0_reg;
  reg     [        N0_W-1:0] commit_n0_next;

  reg                        switch_pending_reg;
  reg                        switch_pending_next;
  reg                        switch_ready_reg;
  reg                        switch_ready_next;
  reg                        switch_bank_reg;
  reg                        switch_bank_next;
  reg     [      SLOT_W-1:0] switch_slot_reg;
  reg     [      SLOT_W-1:0] switch_slot_next;
  reg     [       POS_W-1:0] switch_ref_reg;
  reg     [       POS_W-1:0] switch_ref_next;
  reg     [      DIST_W-1:0] switch_dist_reg;
  reg     [      DIST_W-1:0] switch_dist_next;
  reg     [        N0_W-1:0] job_n0_used_reg;

  reg                        commit_open_reg;
  reg                        commit_open_bank_reg;

  // ==========================================================================
  // Bank fields
  // ==========================================================================
  wire    [         P_W-1:0] p_bank0 = cfg_bank0[`PKD_CFG_P];
  wire    [         P_W-1:0] p_bank1 = cfg_bank1[`PKD_CFG_P];
  wire    [         P_W-1:0] pilot_p = pilot_epoch ? p_bank1 : p_bank0;

  // ==========================================================================
  // Pilot positions
  // ==========================================================================
  reg                        pos_valid_reg;
  reg     [       POS_W-1:0] pos_last_reg;
  reg     [         P_W-1:0] p_last_reg;
  reg     [      BSEQ_W-1:0] block_last_reg;
  reg                        epoch_last_reg;
  reg                        flip_valid_reg;
  reg     [      BSEQ_W-1:0] flip_block_reg;
  reg     [       POS_W-1:0] flip_pos_reg;
  reg     [         P_W-1:0] flip_p_reg;

  wire    [       POS_W-1:0] pilot_pos = pos_valid_reg ?
      pos_last_reg + {{(POS_W - P_W) {1'b0}}, p_last_reg} : {POS_W{1'b0}};

  always @(posedge clk) begin
    if (!aresetn) begin
      pos_valid_reg  <= 1'b0;
      pos_last_reg   <= {POS_W{1'b0}};
      p_last_reg     <= {P_W{1'b0}};
      block_last_reg <= {BSEQ_W{1'b0}};
      epoch_last_reg <= 1'b0;
      flip_valid_reg <= 1'b0;
      flip_block_reg <= {BSEQ_W{1'b0}};
      flip_pos_reg   <= {POS_W{1'b0}};
      flip_p_reg     <= {P_W{1'b0}};
    end else if (pilot_take) begin
      pos_valid_reg  <= 1'b1;
      pos_last_reg   <= pilot_pos;
      p_last_reg     <= pilot_p;
      block_last_reg <= pilot_block_seq;
      epoch_last_reg <= pilot_epoch;
      if (pos_valid_reg && (pilot_epoch != epoch_last_reg)) begin
        flip_valid_reg <= 1'b1;
        flip_block_reg <= pilot_block_seq;
        flip_pos_reg   <= pilot_pos;
        flip_p_reg     <= p_last_reg;
      end
    end
  end

  // ==========================================================================
  // Commit open toward the smoother
  // ==========================================================================
  // A commit stays open until the first pilot of its epoch is taken, and no
  // N0 job starts meanwhile.
  always @(posedge clk) begin
    if (!aresetn) begin
      commit_open_reg      <= 1'b1;
      commit_open_bank_reg <= 1'b0;
    end else if (commit_start) begin
      commit_open_reg      <= 1'b1;
      commit_open_bank_reg <= commit_bank;
    end else if (pilot_take && (pilot_epoch == commit_open_bank_reg)) begin
      commit_open_reg <= 1'b0;
    end
  end

  wire commit_blocks = commit_open_reg || commit_start;

  // ==========================================================================
  // Free slots
  // ==========================================================================
  reg     [       SLOTS-1:0] slot_free;
  reg     [       SLOTS-1:0] bound_mask;
  reg                        free_found;
  reg     [      SLOT_W-1:0] free_slot;
  integer                    slot;
  reg     [      SLOT_W-1:0] slot_index;

  always @* begin
    free_found = 1'b0;
    free_slot  = {SLOT_W{1'b0}};
    slot_index = {SLOT_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_index = slot[SLOT_W-1:0];
      bound_mask[slot] = (bank_bound_reg[0] && bank_slot_reg[0+:SLOT_W] == slot_index) ||
          (bank_bound_reg[1] && bank_slot_reg[SLOT_W+:SLOT_W] == slot_index);
      slot_free[slot] = !bound_mask[slot] && !slot_used[slot] &&
          !(switch_pending_reg && switch_slot_reg == slot_index) &&
          !(job_active_reg && job_slot_reg == slot_index);
    end
    for (slot = SLOTS - 1; slot >= 0; slot = slot - 1) begin
      if (slot_free[slot]) begin
        free_found = 1'b1;
        free_slot  = slot[SLOT_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Engine
  // ==========================================================================
  wire engine_busy;
  wire engine_done;
  wire [FWD_W-1:0] set_fwd_gain;
  wire [BACK_W-1:0] set_back_gain;
  wire [ON_W-1:0] set_back_on;
  wire [COEF_W-1:0] set_coef;
  wire [K_W-1:0] set_k;

  wire [SLOT_W-1:0] pilot_bank_slot = pilot_epoch ? bank_slot_reg[SLOT_W+:SLOT_W] :
      bank_slot_reg[0+:SLOT_W];
  wire [N0_W-1:0] pilot_bank_n0 = n0_reg[pilot_bank_slot*N0_W+:N0_W];

  wire engine_idle = !engine_busy && !job_active_reg;
  wire start_commit = engine_idle && commit_wait_reg && free_found && !commit_start;
  wire cancel_n0 = commit_start && job_active_reg && job_n0_reg;

  // ==========================================================================
  // N0 sources
  // ==========================================================================
  reg estimate_seen_reg;
  reg [N0_W-1:0] estimate_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      estimate_seen_reg <= 1'b0;
      estimate_reg      <= {N0_W{1'b0}};
    end else if (n0_update) begin
      estimate_seen_reg <= 1'b1;
      estimate_reg      <= n0_update_value;
    end
  end

  wire use_estimate = n0_feedback && (estimate_seen_reg || n0_update);
  wire [N0_W-1:0] newest_n0 = !use_estimate ? n0_default :
      n0_update ? n0_update_value : estimate_reg;

  // programmed N0 request at a taken pilot
  wire estimate_in_flight;
  wire start_default = !use_estimate && !commit_blocks && !switch_pending_reg && free_found &&
      !estimate_in_flight && pilot_take && bank_bound_reg[pilot_epoch] &&
      (pilot_bank_n0 != n0_default);

  // ==========================================================================
  // Estimate request
  // ==========================================================================
  // Stage 1 picks the reference pilot, stage 2 places pilot c, stage 3
  // checks it against the last switch, and the job starts in the next cycle.
  wire [SLOT_W-1:0] last_bank_slot = epoch_last_reg ? bank_slot_reg[SLOT_W+:SLOT_W] :
      bank_slot_reg[0+:SLOT_W];
  wire [N0_W-1:0] last_bank_n0 = n0_reg[last_bank_slot*N0_W+:N0_W];
  wire [BSEQ_W-1:0] blocks_to_last = block_last_reg - n0_update_block;
  wire [BSEQ_W-1:0] flip_to_last = block_last_reg - flip_block_reg;
  wire flip_after_c = flip_valid_reg && (flip_to_last < blocks_to_last);

  wire request_open = n0_update && n0_feedback && (n0_update_gen == lock_gen) && pos_valid_reg &&
      !switch_pending_reg && !commit_blocks && free_found && bank_bound_reg[epoch_last_reg] &&
      (n0_update_value != last_bank_n0);

  reg              e1_valid_reg;
  reg [ POS_W-1:0] e1_base_reg;
  reg [BSEQ_W-1:0] e1_blocks_reg;
  reg [   P_W-1:0] e1_p_reg;
  reg [  N0_W-1:0] e1_n0_reg;
  reg              e1_bank_reg;
  reg              e2_valid_reg;
  reg [ POS_W-1:0] e2_pos_reg;
  reg [  N0_W-1:0] e2_n0_reg;
  reg              e2_bank_reg;
  reg              e3_valid_reg;
  reg [ POS_W-1:0] e3_pos_reg;
  reg [  N0_W-1:0] e3_n0_reg;
  reg              e3_bank_reg;

  reg              last_switch_valid_reg;
  reg [ POS_W-1:0] last_switch_pos_reg;

  wire [BSEQ_W+P_W-1:0] c_offset = e1_blocks_reg * e1_p_reg;
  wire [POS_W-1:0] c_pos = e1_base_reg - {{(POS_W - BSEQ_W - P_W) {1'b0}}, c_offset};
  wire [POS_W-1:0] c_after_switch = e2_pos_reg - last_switch_pos_reg;
  wire c_in_order = !last_switch_valid_reg || !c_after_switch[POS_W-1];

  always @(posedge clk) begin
    if (!aresetn) begin
      e1_valid_reg <= 1'b0;
      e2_valid_reg <= 1'b0;
      e3_valid_reg <= 1'b0;
    end else begin
      e1_valid_reg <= request_open;
      e2_valid_reg <= e1_valid_reg && !commit_start;
      e3_valid_reg <= e2_valid_reg && !commit_start && c_in_order;
    end
  end

  always @(posedge clk) begin
    e1_base_reg   <= flip_after_c ? flip_pos_reg : pos_last_reg;
    e1_blocks_reg <= flip_after_c ? (flip_block_reg - n0_update_block) : blocks_to_last;
    e1_p_reg      <= flip_after_c ? flip_p_reg : p_last_reg;
    e1_n0_reg     <= n0_update_value;
    e1_bank_reg   <= epoch_last_reg;
    e2_pos_reg    <= c_pos;
    e2_n0_reg     <= e1_n0_reg;
    e2_bank_reg   <= e1_bank_reg;
    e3_pos_reg    <= e2_pos_reg;
    e3_n0_reg     <= e2_n0_reg;
    e3_bank_reg   <= e2_bank_reg;
  end

  assign estimate_in_flight = e1_valid_reg || e2_valid_reg || e3_valid_reg;
  wire start_estimate = e3_valid_reg && !commit_start;
  wire start_n0 = start_default || start_estimate;
  wire job_bank = start_estimate ? e3_bank_reg : pilot_epoch;

  // The job reads K, P, RECIP_P and PN_VAR of its bank only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`PKD_CFG_W-1:0] job_cfg = start_commit ? (commit_bank_reg ? cfg_bank1 : cfg_bank0) :
      (job_bank ? cfg_bank1 : cfg_bank0);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [N0_W-1:0] job_n0 = (start_commit && !commit_live_reg) ? commit_n0_reg :
      start_estimate ? e3_n0_reg : n0_default;

  pkd_kalman_gain u_gain (
      .clk          (clk),
      .aresetn      (aresetn),
      .start        (start_commit || start_n0),
      .cancel       (cancel_n0),
      .cfg_k        (job_cfg[`PKD_CFG_K]),
      .cfg_p        (job_cfg[`PKD_CFG_P]),
      .cfg_recip_p  (job_cfg[`PKD_CFG_RECIP_P]),
      .cfg_pn_var   (job_cfg[`PKD_CFG_PN_VAR]),
      .n0           (job_n0),
      .busy         (engine_busy),
      .done         (engine_done),
      .set_fwd_gain (set_fwd_gain),
      .set_back_gain(set_back_gain),
      .set_back_on  (set_back_on),
      .set_coef     (set_coef),
      .set_k        (set_k)
  );

  // ==========================================================================
  // N0 switch point
  // ==========================================================================
  wire [POS_W-1:0] switch_gap = pilot_pos - switch_ref_reg;
  wire switch_due = pilot_take && switch_pending_reg && pilot_sf && !switch_gap[POS_W-1] &&
      (switch_gap >= {{(POS_W - DIST_W) {1'b0}}, switch_dist_reg});
  wire switch_now = switch_due && switch_ready_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      last_switch_valid_reg <= 1'b0;
      last_switch_pos_reg   <= {POS_W{1'b0}};
    end else if (switch_now) begin
      last_switch_valid_reg <= 1'b1;
      last_switch_pos_reg   <= pilot_pos;
    end
  end

  assign pilot_slot = (switch_now && switch_bank_reg == pilot_epoch) ? switch_slot_reg :
      pilot_bank_slot;
  assign pilot_k = k_reg[pilot_slot*K_W+:K_W];

  // ==========================================================================
  // Jobs and binding
  // ==========================================================================
  always @* begin
    bank_slot_next = bank_slot_reg;
    bank_bound_next = bank_bound_reg;
    job_active_next = job_active_reg;
    job_n0_next = job_n0_reg;
    job_bank_next = job_bank_reg;
    job_slot_next = job_slot_reg;
    commit_wait_next = commit_wait_reg;
    commit_bank_next = commit_bank_reg;
    commit_live_next = commit_live_reg;
    commit_n0_next = commit_n0_reg;
    switch_pending_next = switch_pending_reg;
    switch_ready_next = switch_ready_reg;
    switch_bank_next = switch_bank_reg;
    switch_slot_next = switch_slot_reg;
    switch_ref_next = switch_ref_reg;
    switch_dist_next = switch_dist_reg;

    if (switch_now) begin
      switch_pending_next = 1'b0;
      switch_ready_next = 1'b0;
      bank_slot_next[switch_bank_reg*SLOT_W+:SLOT_W] = switch_slot_reg;
      bank_bound_next[switch_bank_reg] = 1'b1;
    end

    // finished set
    if (engine_done && job_active_reg) begin
      job_active_next = 1'b0;
      if (job_n0_reg) begin
        switch_ready_next = 1'b1;
      end else begin
        bank_slot_next[job_bank_reg*SLOT_W+:SLOT_W] = job_slot_reg;
        bank_bound_next[job_bank_reg] = 1'b1;
      end
    end

    if (start_commit) begin
      commit_wait_next = 1'b0;
      job_active_next = 1'b1;
      job_n0_next = 1'b0;
      job_bank_next = commit_bank_reg;
      job_slot_next = free_slot;
    end

    if (start_n0) begin
      job_active_next = 1'b1;
      job_n0_next = 1'b1;
      job_bank_next = job_bank;
      job_slot_next = free_slot;
      switch_pending_next = 1'b1;
      switch_ready_next = 1'b0;
      switch_bank_next = job_bank;
      switch_slot_next = free_slot;
      switch_ref_next = start_estimate ? e3_pos_reg : pilot_pos;
      switch_dist_next = start_estimate ? ESTIMATE_SYMBOLS : DEFAULT_SYMBOLS;
    end

    // A commit stops an N0 job and drops a pending switch of its own bank,
    // because the committed bank carries the newest N0 from its flip on.
    if (commit_start) begin
      commit_wait_next = 1'b1;
      commit_bank_next = commit_bank;
      commit_live_next = 1'b0;
      commit_n0_next   = newest_n0;
      if (cancel_n0 || (switch_pending_reg && switch_bank_reg == commit_bank)) begin
        job_active_next = job_active_next && !job_n0_reg;
        switch_pending_next = 1'b0;
        switch_ready_next = 1'b0;
      end
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================
  always @(posedge clk) begin
    if (!aresetn) begin
      bank_slot_reg <= {(2 * SLOT_W) {1'b0}};
      bank_bound_reg <= 2'b00;
      job_active_reg <= 1'b0;
      job_n0_reg <= 1'b0;
      job_bank_reg <= 1'b0;
      job_slot_reg <= {SLOT_W{1'b0}};
      commit_wait_reg <= 1'b1;
      commit_bank_reg <= 1'b0;
      commit_live_reg <= 1'b1;
      commit_n0_reg <= {N0_W{1'b0}};
      switch_pending_reg <= 1'b0;
      switch_ready_reg <= 1'b0;
      switch_bank_reg <= 1'b0;
      switch_slot_reg <= {SLOT_W{1'b0}};
      switch_ref_reg <= {POS_W{1'b0}};
      switch_dist_reg <= DEFAULT_SYMBOLS;
      k_reg <= {(SLOTS * K_W) {1'b0}};
      n0_reg <= {(SLOTS * N0_W) {1'b0}};
    end else begin
      bank_slot_reg <= bank_slot_next;
      bank_bound_reg <= bank_bound_next;
      job_active_reg <= job_active_next;
      job_n0_reg <= job_n0_next;
      job_bank_reg <= job_bank_next;
      job_slot_reg <= job_slot_next;
      commit_wait_reg <= commit_wait_next;
      commit_bank_reg <= commit_bank_next;
      commit_live_reg <= commit_live_next;
      commit_n0_reg <= commit_n0_next;
      switch_pending_reg <= switch_pending_next;
      switch_ready_reg <= switch_ready_next;
      switch_bank_reg <= switch_bank_next;
      switch_slot_reg <= switch_slot_next;
      switch_ref_reg <= switch_ref_next;
      switch_dist_reg <= switch_dist_next;
      if (slot_write) begin
        k_reg[job_slot_reg*K_W+:K_W]    <= set_k;
        n0_reg[job_slot_reg*N0_W+:N0_W] <= job_n0_used_reg;
      end
    end
  end

  // N0 of the running job, kept for the slot
  always @(posedge clk) begin
    if (start_commit || start_n0) begin
      job_n0_used_reg <= job_n0;
    end
  end

  // slot contents
  always @(posedge clk) begin
    if (slot_write) begin
      fwd_gain_reg[job_slot_reg*FWD_W+:FWD_W] <= set_fwd_gain;
      back_gain_reg[job_slot_reg*BACK_W+:BACK_W] <= set_back_gain;
      back_on_reg[job_slot_reg*ON_W+:ON_W] <= set_back_on;
      coef_reg[job_slot_reg*COEF_W+:COEF_W] <= set_coef;
    end
  end

  assign slot_write = engine_done && job_active_reg;
  assign slot_write_index = job_slot_reg;
  assign slot_bound = bound_mask;
  assign slot_fwd_gain = fwd_gain_reg;
  assign slot_back_gain = back_gain_reg;
  assign slot_back_on = back_on_reg;
  assign slot_coef = coef_reg;
  assign gains_busy = job_active_reg || commit_wait_reg || engine_busy;

endmodule
