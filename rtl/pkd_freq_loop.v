// ============================================================================
// pkd_freq_loop.v : NCO step register and fine frequency loop
// ============================================================================
`include "pkd_defines.vh"

module pkd_freq_loop (
    input  wire                    clk,
    input  wire                    aresetn,
    // Controls
    input  wire [            15:0] freq_step,
    input  wire                    freq_acquire,
    input  wire                    freq_loop,
    input  wire                    freq_alias,
    input  wire [             3:0] freq_kp,
    input  wire [             3:0] freq_ki,
    input  wire [             2:0] seq_state,
    input  wire                    seq_restart,
    input  wire                    alias_step,
    input  wire                    alias_step_down,
    // Only the reciprocal of P is read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `PKD_CFG_W-1:0] cfg_bank0,
    input  wire [  `PKD_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    // Pilot phases
    input  wire                    pilot_valid,
    input  wire [`PKD_PHASE_W-1:0] pilot_phase_x,
    input  wire [`PKD_PHASE_W-1:0] pilot_phase_y,
    input  wire [ `PKD_BSEQ_W-1:0] pilot_block_seq,
    input  wire                    pilot_epoch,
    input  wire [  `PKD_GEN_W-1:0] pilot_gen,
    input  wire [             7:0] pilot_version,
    // Training estimate
    input  wire                    tap_valid,
    input  wire                    tap_sync,
    input  wire [  `PKD_GEN_W-1:0] tap_gen,
    input  wire                    estimate_valid,
    input  wire [            23:0] estimate,
    input  wire [             7:0] estimate_version,
    input  wire [  `PKD_GEN_W-1:0] estimate_gen,
    // Step and state
    output wire [            23:0] step,
    output wire [             7:0] step_version,
    output wire                    acq_pending,
    output wire                    acq_done,
    output wire                    loop_active,
    output wire                    alias_run,
    output wire                    alias_restart
);

  // ==========================================================================
  // Widths and states
  // ==========================================================================
  localparam STEP_W = 24;
  localparam PHASE_W = `PKD_PHASE_W;
  localparam DIFF_W = PHASE_W + 1;
  localparam RECIP_W = 18;
  localparam PRODUCT_W = DIFF_W + RECIP_W + 1;
  localparam ERROR_SHIFT = 14;
  localparam ERROR_W = PRODUCT_W - ERROR_SHIFT;
  localparam VERSION_W = 8;
  localparam STEP_FRAC_W = 8;
  localparam ALIAS_SHIFT = 3;

  localparam [2:0] SEQ_FRAME = 3'd3;
  localparam [2:0] SEQ_FINE = 3'd4;
  localparam [2:0] SEQ_LOCKED = 3'd5;
  localparam [2:0] SEQ_MANUAL = 3'd7;

  // ==========================================================================
  // Modes
  // ==========================================================================
  wire manual = (seq_state == SEQ_MANUAL);
  wire acq_run = (seq_state == SEQ_FRAME) | (manual & freq_acquire);
  wire loop_mode = (seq_state == SEQ_FINE) | (seq_state == SEQ_LOCKED) | (manual & freq_loop);

  reg done_reg;
  reg [`PKD_GEN_W-1:0] done_gen_reg;

  wire pending = acq_run & ~done_reg;
  wire running = loop_mode & ~pending;

  // ==========================================================================
  // Step register
  // ==========================================================================
  reg [STEP_W-1:0] step_reg;
  reg [VERSION_W-1:0] version_reg;
  reg [15:0] last_freq_step_reg;
  reg alias_restart_reg;
  reg acq_done_reg;
  reg last_epoch_reg;

  wire [STEP_W-1:0] programmed = {freq_step, {STEP_FRAC_W{1'b0}}};
  wire freq_step_change = (freq_step != last_freq_step_reg);

  wire [RECIP_W-1:0] recip_bank0 = cfg_bank0[`PKD_CFG_RECIP_P];
  wire [RECIP_W-1:0] recip_bank1 = cfg_bank1[`PKD_CFG_RECIP_P];
  wire [RECIP_W-1:0] alias_recip = last_epoch_reg ? recip_bank1 : recip_bank0;
  /* verilator lint_off WIDTHEXPAND */
  wire [STEP_W-1:0] alias_delta = {alias_recip, {ALIAS_SHIFT{1'b0}}};
  /* verilator lint_on WIDTHEXPAND */

  wire apply = estimate_valid & pending & (estimate_version == version_reg);

  // Loop update, from the last pipeline stage below
  wire loop_write;
  wire [STEP_W-1:0] loop_update;

  wire write_programmed = freq_step_change;
  wire write_estimate = ~write_programmed & apply;
  wire write_alias = ~write_programmed & ~apply & alias_step;
  wire write_loop = ~write_programmed & ~apply & ~alias_step & loop_write;
  wire outside_write = write_programmed | write_estimate | write_alias;

  always @(posedge clk) begin
    if (!aresetn || seq_restart) begin
      step_reg <= programmed;
    end else if (write_programmed) begin
      step_reg <= programmed;
    end else if (write_estimate) begin
      step_reg <= step_reg + estimate;
    end else if (write_alias) begin
      step_reg <= alias_step_down ? step_reg - alias_delta : step_reg + alias_delta;
    end else if (write_loop) begin
      step_reg <= step_reg + loop_update;
    end
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      version_reg        <= {VERSION_W{1'b0}};
      last_freq_step_reg <= freq_step;
      alias_restart_reg  <= 1'b0;
      acq_done_reg       <= 1'b0;
      last_epoch_reg     <= 1'b0;
    end else begin
      if (seq_restart || outside_write || write_loop) begin
        version_reg <= version_reg + 1'b1;
      end
      last_freq_step_reg <= freq_step;
      alias_restart_reg  <= seq_restart | outside_write;
      acq_done_reg       <= ~seq_restart & write_estimate;
      if (pilot_valid) begin
        last_epoch_reg <= pilot_epoch;
      end
    end
  end

  // ==========================================================================
  // Estimate bookkeeping
  // ==========================================================================
  wire new_generation = tap_valid & tap_sync & (tap_gen != done_gen_reg);

  always @(posedge clk) begin
    if (!aresetn || seq_restart || !acq_run) begin
      done_reg     <= 1'b0;
      done_gen_reg <= {`PKD_GEN_W{1'b0}};
    end else if (write_estimate) begin
      done_reg     <= 1'b1;
      done_gen_reg <= estimate_gen;
    end else if (new_generation) begin
      done_reg <= 1'b0;
    end
  end

  // ==========================================================================
  // Stage 1: pilot pair and phase differences
  // ==========================================================================
  reg previous_valid_reg;
  reg [PHASE_W-1:0] previous_x_reg;
  reg [PHASE_W-1:0] previous_y_reg;
  reg [`PKD_BSEQ_W-1:0] previous_block_reg;
  reg previous_epoch_reg;
  reg [`PKD_GEN_W-1:0] previous_gen_reg;
  reg [VERSION_W-1:0] previous_version_reg;

  wire pair_ok = running & previous_valid_reg &
      (pilot_gen == previous_gen_reg) &
      (pilot_epoch == previous_epoch_reg) &
      (pilot_block_seq == previous_block_reg + 1'b1) &
      (pilot_version == previous_version_reg);

  always @(posedge clk) begin
    if (!aresetn || seq_restart) begin
      previous_valid_reg <= 1'b0;
    end else if (pilot_valid) begin
      previous_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (pilot_valid) begin
      previous_x_reg       <= pilot_phase_x;
      previous_y_reg       <= pilot_phase_y;
      previous_block_reg   <= pilot_block_seq;
      previous_epoch_reg   <= pilot_epoch;
      previous_gen_reg     <= pilot_gen;
      previous_version_reg <= pilot_version;
    end
  end

  reg                        pair_1_reg;
  reg signed [  PHASE_W-1:0] diff_x_1_reg;
  reg signed [  PHASE_W-1:0] diff_y_1_reg;
  reg        [  RECIP_W-1:0] recip_1_reg;
  reg        [VERSION_W-1:0] version_1_reg;

  always @(posedge clk) begin
    if (!aresetn || seq_restart) begin
      pair_1_reg <= 1'b0;
    end else begin
      pair_1_reg <= pilot_valid & pair_ok;
    end
  end

  always @(posedge clk) begin
    diff_x_1_reg  <= pilot_phase_x - previous_x_reg;
    diff_y_1_reg  <= pilot_phase_y - previous_y_reg;
    recip_1_reg   <= pilot_epoch ? recip_bank1 : recip_bank0;
    version_1_reg <= pilot_version;
  end

  // ==========================================================================
  // Stage 2: sum of both polarizations
  // ==========================================================================
  reg                        pair_2_reg;
  reg signed [   DIFF_W-1:0] diff_2_reg;
  reg        [  RECIP_W-1:0] recip_2_reg;
  reg        [VERSION_W-1:0] version_2_reg;

  always @(posedge clk) begin
    if (!aresetn || seq_restart) begin
      pair_2_reg <= 1'b0;
    end else begin
      pair_2_reg <= pair_1_reg;
    end
  end

  always @(posedge clk) begin
    diff_2_reg <= {diff_x_1_reg[PHASE_W-1], diff_x_1_reg} + {diff_y_1_reg[PHASE_W-1], diff_y_1_reg};
    recip_2_reg <= recip_1_reg;
    version_2_reg <= version_1_reg;
  end

  // ==========================================================================
  // Stage 3: frequency error in step units
  // ==========================================================================
  reg                         pair_3_reg;
  reg signed  [  ERROR_W-1:0] error_3_reg;
  reg         [VERSION_W-1:0] version_3_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W-1:0] error_product = diff_2_reg * $signed({1'b0, recip_2_reg});
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!aresetn || seq_restart) begin
      pair_3_reg <= 1'b0;
    end else begin
      pair_3_reg <= pair_2_reg;
    end
  end

  always @(posedge clk) begin
    error_3_reg   <= error_product[PRODUCT_W-1:ERROR_SHIFT];
    version_3_reg <= version_2_reg;
  end

  // ==========================================================================
  // Stage 4: PI terms
  // ==========================================================================
  reg signed [  ERROR_W-1:0] last_error_reg;

  reg                        pair_4_reg;
  reg signed [  ERROR_W-1:0] error_4_reg;
  reg signed [  ERROR_W+1:0] integral_4_reg;
  reg signed [  ERROR_W+1:0] proportional_4_reg;
  reg        [VERSION_W-1:0] version_4_reg;

  function signed [ERROR_W+1:0] round_shift;
    input signed [ERROR_W+1:0] value;
    input [3:0] shift;
    reg signed [ERROR_W+1:0] half;
    begin
      if (shift == 4'd0) begin
        round_shift = {(ERROR_W + 2) {1'b0}};
      end else begin
        half = {{(ERROR_W + 1) {1'b0}}, 1'b1} <<< (shift - 4'd1);
        round_shift = (value + half) >>> shift;
      end
    end
  endfunction

  wire signed [ERROR_W+1:0] error_wide = {{2{error_3_reg[ERROR_W-1]}}, error_3_reg};
  wire signed [ERROR_W+1:0] change_wide = error_wide - {{2{last_error_reg[ERROR_W-1]}}, last_error_reg};
  wire signed [ERROR_W+1:0] integral_term = round_shift(error_wide, freq_ki);
  wire signed [ERROR_W+1:0] proportional_term = round_shift(change_wide, freq_kp);

  always @(posedge clk) begin
    if (!aresetn || seq_restart) begin
      pair_4_reg <= 1'b0;
    end else begin
      pair_4_reg <= pair_3_reg;
    end
  end

  always @(posedge clk) begin
    error_4_reg        <= error_3_reg;
    integral_4_reg     <= integral_term;
    proportional_4_reg <= proportional_term;
    version_4_reg      <= version_3_reg;
  end

  // ==========================================================================
  // Step write
  // ==========================================================================
  wire signed [ERROR_W+1:0] update_sum = integral_4_reg + proportional_4_reg;

  assign loop_write  = pair_4_reg & running & (version_4_reg == version_reg);
  assign loop_update = update_sum;

  // The last error is kept only across updates that the loop makes itself.
  always @(posedge clk) begin
    if (!aresetn || seq_restart || !running || outside_write) begin
      last_error_reg <= {ERROR_W{1'b0}};
    end else if (write_loop) begin
      last_error_reg <= error_4_reg;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign step          = step_reg;
  assign step_version  = version_reg;
  assign acq_pending   = pending;
  assign acq_done      = acq_done_reg;
  assign loop_active   = running;
  assign alias_run     = (seq_state == SEQ_FINE) | (manual & freq_alias);
  assign alias_restart = alias_restart_reg;

endmodule
