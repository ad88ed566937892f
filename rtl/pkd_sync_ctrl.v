// ============================================================================
// pkd_sync_ctrl.v : frame hunt, pilot confirmation and lock control
// ============================================================================
`include "pkd_defines.vh"

module pkd_sync_ctrl #(
    parameter LANES = 16,
    parameter SYM_COUNT_W = 20
) (
    input  wire                                 clk,
    input  wire                                 aresetn,
    input  wire                                 pass_valid,
    input  wire [SYM_COUNT_W-$clog2(LANES)-1:0] pass_row,
    input  wire [                  8*LANES-1:0] pass_bits,
    input  wire                                 row_valid,
    input  wire [SYM_COUNT_W-$clog2(LANES)-1:0] row_index,
    input  wire [       `PKD_POLS*LANES*14-1:0] row_coarse,
    input  wire                                 sync_enable,
    input  wire [                         15:0] sync_threshold,
    input  wire [                          4:0] sync_confirm,
    input  wire [                          3:0] sync_miss_limit,
    input  wire [                          8:0] pilot_spacing,
    input  wire [              SYM_COUNT_W-1:0] first_pilot_offset,
    input  wire [              SYM_COUNT_W-1:0] cutoff_offset,
    input  wire [              SYM_COUNT_W-1:0] lock_offset,
    input  wire                                 flip_unlocked,
    input  wire [              SYM_COUNT_W-1:0] flip_symbol,
    input  wire                                 expect_valid,
    input  wire [              SYM_COUNT_W-1:0] expect_symbol,
    output wire [                          1:0] sync_state,
    output wire [                          1:0] sync_hypothesis,
    output wire [                          3:0] sync_xy_offset,
    output wire                                 sync_lof,
    output wire [               `PKD_GEN_W-1:0] lock_gen,
    output wire                                 arm_valid,
    output wire [              SYM_COUNT_W-1:0] arm_symbol
);

  // ==========================================================================
  // Widths, states and constants
  // ==========================================================================
  localparam POS_W = $clog2(LANES);
  localparam ROW_W = SYM_COUNT_W - POS_W;
  localparam COARSE_W = 7;
  localparam COARSE_CPX_W = 2 * COARSE_W;
  localparam ROW_DATA_W = `PKD_POLS * LANES * COARSE_CPX_W;
  localparam WINDOW_W = LANES + 6;
  localparam HYPOTHESES = 4;
  localparam DELAY_ROWS = 7;
  localparam PRODUCT_W = 2 * COARSE_W + 2;
  localparam SCALED_W = PRODUCT_W - 4;
  localparam ACCUM_W = 16;
  localparam ENERGY_W = 24;
  localparam COUNT_W = 5;
  localparam SQUARE_W = 2 * ACCUM_W;
  localparam TOTAL_W = ENERGY_W + COUNT_W;
  localparam NORM_SHIFT = 13;
  localparam LFSR_W = `PKD_PILOT_LFSR_W;

  localparam [1:0] STATE_HUNT = 2'd0;
  localparam [1:0] STATE_CONFIRM = 2'd1;
  localparam [1:0] STATE_LOCK = 2'd2;

  localparam [SYM_COUNT_W-1:0] HOLD_SYMBOLS = `PKD_FLIP_SYMBOLS;
  localparam [COUNT_W-1:0] MIN_PILOTS = 5'd2;

  // Quadrant of a known code
  function [1:0] quadrant;
    input [1:0] code;
    begin
      case (code)
        2'b11:   quadrant = 2'd0;
        2'b10:   quadrant = 2'd1;
        2'b00:   quadrant = 2'd2;
        default: quadrant = 2'd3;
      endcase
    end
  endfunction

  function [LFSR_W-1:0] pilot_advance;
    input [LFSR_W-1:0] state;
    reg first;
    reg second;
    begin
      first = state[8] ^ state[4];
      second = state[7] ^ state[3];
      pilot_advance = {state[6:0], first, second};
    end
  endfunction

  // Only the tap bits of the next two steps form the code.
  /* verilator lint_off UNUSEDSIGNAL */
  function [1:0] pilot_code;
    input [LFSR_W-1:0] state;
    begin
      pilot_code = {state[7] ^ state[3], state[8] ^ state[4]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  genvar lane;
  genvar hyp;
  genvar pol;

  // ==========================================================================
  // State registers
  // ==========================================================================
  reg  [            1:0] state_reg;
  reg  [            1:0] hypothesis_reg;
  reg  [            3:0] xy_offset_reg;
  reg                    lof_reg;
  reg  [ `PKD_GEN_W-1:0] gen_reg;
  reg  [            3:0] miss_reg;
  reg                    arm_reg;
  reg  [SYM_COUNT_W-1:0] arm_symbol_reg;

  wire                   confirming = (state_reg == STATE_CONFIRM);
  wire                   locked = (state_reg == STATE_LOCK);
  wire                   swap = hypothesis_reg[0];
  wire                   conjugate = hypothesis_reg[1];

  // ==========================================================================
  // Hunt: pass history and row events
  // ==========================================================================
  // The row before the newest is decided, with three symbols either side.
  reg  [    8*LANES-1:0] pass_previous_reg;
  // Only the last three lanes of the older row are read.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [    8*LANES-1:0] pass_older_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!aresetn) begin
      pass_previous_reg <= {8 * LANES{1'b0}};
      pass_older_reg    <= {8 * LANES{1'b0}};
    end else if (pass_valid) begin
      pass_previous_reg <= pass_bits;
      pass_older_reg    <= pass_previous_reg;
    end
  end

  wire [LANES-1:0] first_now[0:HYPOTHESES-1];
  wire [LANES-1:0] second_now[0:HYPOTHESES-1];
  wire [HYPOTHESES-1:0] hyp_found;
  wire [HYPOTHESES-1:0] hyp_match;
  wire [2:0] hyp_delta[0:HYPOTHESES-1];
  wire [POS_W-1:0] hyp_lane[0:HYPOTHESES-1];

  generate
    for (hyp = 0; hyp < HYPOTHESES; hyp = hyp + 1) begin : g_hyp
      localparam integer SWAP = hyp % 2;
      localparam integer CONJ = hyp / 2;
      localparam integer FIRST_BASE = ((0 * 2 + SWAP) * 2 + CONJ) * LANES;
      localparam integer SECOND_BASE = ((1 * 2 + (1 - SWAP)) * 2 + CONJ) * LANES;

      assign first_now[hyp]  = pass_bits[FIRST_BASE+:LANES];
      assign second_now[hyp] = pass_bits[SECOND_BASE+:LANES];

      wire [LANES-1:0] first_peak = pass_previous_reg[FIRST_BASE+:LANES];
      wire [WINDOW_W-1:0] second_window = {
        pass_bits[SECOND_BASE+:3],
        pass_previous_reg[SECOND_BASE+:LANES],
        pass_older_reg[SECOND_BASE+LANES-3+:3]
      };

      // Lag order -1, +1, -2, +2, -3, +3
      wire [LANES-1:0] is_match;
      wire [LANES-1:0] is_event;
      wire [2:0] lane_delta[0:LANES-1];

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        wire [6:0] near = second_window[lane+:7];
        assign is_match[lane] = first_peak[lane] & near[3];
        assign is_event[lane] = first_peak[lane] & (|near);
        assign lane_delta[lane] = near[3] ? 3'd0 :
                                  near[2] ? 3'b111 :
                                  near[4] ? 3'b001 :
                                  near[1] ? 3'b110 :
                                  near[5] ? 3'b010 :
                                  near[0] ? 3'b101 : 3'b011;
      end

      reg [POS_W-1:0] first_lane;
      integer index;
      always @* begin
        first_lane = {POS_W{1'b0}};
        for (index = LANES - 1; index >= 0; index = index - 1) begin
          if (is_event[index]) begin
            first_lane = index[POS_W-1:0];
          end
        end
      end

      assign hyp_found[hyp] = |is_event;
      assign hyp_match[hyp] = is_match[first_lane];
      assign hyp_delta[hyp] = lane_delta[first_lane];
      assign hyp_lane[hyp]  = first_lane;
    end
  endgenerate

  wire [1:0] chosen = hyp_found[0] ? 2'd0 : hyp_found[1] ? 2'd1 : hyp_found[2] ? 2'd2 : 2'd3;

  reg event_valid_reg;
  reg event_match_reg;
  reg [2:0] event_delta_reg;
  reg [1:0] event_hyp_reg;
  reg [SYM_COUNT_W-1:0] event_symbol_reg;

  wire [ROW_W-1:0] decided_row = pass_row - 1'b1;

  always @(posedge clk) begin
    if (!aresetn) begin
      event_valid_reg <= 1'b0;
    end else begin
      event_valid_reg <= pass_valid & (|hyp_found);
    end
  end

  always @(posedge clk) begin
    event_match_reg  <= hyp_match[chosen];
    event_delta_reg  <= hyp_delta[chosen];
    event_hyp_reg    <= chosen;
    event_symbol_reg <= {decided_row, hyp_lane[chosen]};
  end

  // ==========================================================================
  // Settings hold-off
  // ==========================================================================
  reg hold_reg;
  reg [SYM_COUNT_W-1:0] release_reg;

  wire [SYM_COUNT_W-1:0] decided_first = {decided_row, {POS_W{1'b0}}};
  wire [SYM_COUNT_W-1:0] decided_margin = decided_first - release_reg;
  wire [SYM_COUNT_W-1:0] event_margin = event_symbol_reg - release_reg;
  wire accepted = ~hold_reg | ~event_margin[SYM_COUNT_W-1];

  always @(posedge clk) begin
    if (!aresetn) begin
      hold_reg    <= 1'b1;
      release_reg <= HOLD_SYMBOLS;
    end else if (flip_unlocked) begin
      hold_reg    <= 1'b1;
      release_reg <= flip_symbol + HOLD_SYMBOLS;
    end else if (pass_valid & ~decided_margin[SYM_COUNT_W-1]) begin
      hold_reg <= 1'b0;
    end
  end

  // ==========================================================================
  // Confirmation: delayed rows and pilot select
  // ==========================================================================
  // Rows wait DELAY_ROWS rows so that the pilots just after a training have
  // not gone past when the hunt event arrives.
  reg [ROW_DATA_W-1:0] delay_reg      [0:DELAY_ROWS-1];
  reg                  late_valid_reg;
  reg [ROW_DATA_W-1:0] late_row_reg;
  reg [     ROW_W-1:0] late_index_reg;

  always @(posedge clk) begin
    if (row_valid) begin
      delay_reg[0] <= row_coarse;
    end
  end

  generate
    for (lane = 1; lane < DELAY_ROWS; lane = lane + 1) begin : g_delay
      always @(posedge clk) begin
        if (row_valid) begin
          delay_reg[lane] <= delay_reg[lane-1];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!aresetn) begin
      late_valid_reg <= 1'b0;
    end else begin
      late_valid_reg <= row_valid;
    end
  end

  always @(posedge clk) begin
    if (row_valid) begin
      late_row_reg   <= delay_reg[DELAY_ROWS-1];
      late_index_reg <= row_index - DELAY_ROWS[ROW_W-1:0];
    end
  end

  // Confirmation tracker
  reg [SYM_COUNT_W-1:0] pilot_symbol_reg;
  reg [SYM_COUNT_W-1:0] cutoff_reg;
  reg [SYM_COUNT_W-1:0] lock_symbol_reg;
  reg [COUNT_W-1:0] pilot_count_reg;
  reg [COUNT_W-1:0] pilot_target_reg;
  reg [LFSR_W-1:0] lfsr_reg[0:`PKD_POLS-1];
  reg tracking_reg;

  wire                   pilot_here = confirming & tracking_reg & late_valid_reg &
                                      (pilot_symbol_reg[SYM_COUNT_W-1:POS_W] == late_index_reg);
  wire [SYM_COUNT_W-1:0] pilot_after = pilot_symbol_reg + {{(SYM_COUNT_W - 9) {1'b0}}, pilot_spacing};
  wire [SYM_COUNT_W-1:0] pilot_room = cutoff_reg - pilot_after;
  wire pilot_last = (pilot_count_reg + 1'b1 == pilot_target_reg) | pilot_room[SYM_COUNT_W-1];

  wire start_confirm;

  always @(posedge clk) begin
    if (!aresetn) begin
      tracking_reg <= 1'b0;
    end else if (start_confirm) begin
      tracking_reg <= 1'b1;
    end else if (~confirming | (pilot_here & pilot_last)) begin
      tracking_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start_confirm) begin
      pilot_symbol_reg <= event_symbol_reg + first_pilot_offset;
      cutoff_reg       <= event_symbol_reg + cutoff_offset;
      lock_symbol_reg  <= event_symbol_reg + lock_offset;
      pilot_count_reg  <= {COUNT_W{1'b0}};
      pilot_target_reg <= (sync_confirm < MIN_PILOTS) ? MIN_PILOTS : sync_confirm;
      lfsr_reg[0]      <= `PKD_PILOT_SEED_X;
      lfsr_reg[1]      <= `PKD_PILOT_SEED_Y;
    end else if (pilot_here) begin
      pilot_symbol_reg <= pilot_after;
      pilot_count_reg  <= pilot_count_reg + 1'b1;
      lfsr_reg[0]      <= pilot_advance(lfsr_reg[0]);
      lfsr_reg[1]      <= pilot_advance(lfsr_reg[1]);
    end
  end

  // Stage 1: pilot lane of both outputs
  reg select_valid_reg;
  reg select_first_reg;
  reg select_last_reg;
  reg [COUNT_W-1:0] select_terms_reg;
  reg [COARSE_CPX_W-1:0] select_symbol_reg[0:`PKD_POLS-1];
  reg [1:0] select_code_reg[0:`PKD_POLS-1];

  always @(posedge clk) begin
    if (!aresetn) begin
      select_valid_reg <= 1'b0;
    end else begin
      select_valid_reg <= pilot_here;
    end
  end

  always @(posedge clk) begin
    select_first_reg <= (pilot_count_reg == {COUNT_W{1'b0}});
    select_last_reg  <= pilot_last;
    select_terms_reg <= pilot_count_reg;
  end

  generate
    for (pol = 0; pol < `PKD_POLS; pol = pol + 1) begin : g_select
      wire [COARSE_CPX_W-1:0] lane_symbol[0:LANES-1];
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        assign lane_symbol[lane] = late_row_reg[(pol*LANES+lane)*COARSE_CPX_W+:COARSE_CPX_W];
      end

      // Hypothesis applied in the next stage
      always @(posedge clk) begin
        select_symbol_reg[pol] <= lane_symbol[pilot_symbol_reg[POS_W-1:0]];
        select_code_reg[pol]   <= pilot_code(lfsr_reg[pol]);
      end
    end
  endgenerate

  // ==========================================================================
  // Confirmation: differential pilot correlation
  // ==========================================================================
  // Stage 2: products with the previous pilot, conjugated under hypothesis
  reg product_valid_reg;
  reg product_last_reg;
  reg [COUNT_W-1:0] product_terms_reg;
  reg signed [SCALED_W-1:0] scaled_re_reg[0:`PKD_POLS-1];
  reg signed [SCALED_W-1:0] scaled_im_reg[0:`PKD_POLS-1];
  reg [1:0] step_reg[0:`PKD_POLS-1];
  reg [COARSE_CPX_W-1:0] previous_symbol_reg[0:`PKD_POLS-1];
  reg [1:0] previous_code_reg[0:`PKD_POLS-1];

  always @(posedge clk) begin
    if (!aresetn) begin
      product_valid_reg <= 1'b0;
    end else begin
      product_valid_reg <= confirming & select_valid_reg & ~select_first_reg;
    end
  end

  always @(posedge clk) begin
    product_last_reg  <= select_last_reg;
    product_terms_reg <= select_terms_reg;
  end

  generate
    for (pol = 0; pol < `PKD_POLS; pol = pol + 1) begin : g_product
      wire [COARSE_CPX_W-1:0] current = swap ? select_symbol_reg[1-pol] : select_symbol_reg[pol];
      wire signed [COARSE_W-1:0] a_re = current[0+:COARSE_W];
      wire signed [COARSE_W-1:0] a_im = current[COARSE_W+:COARSE_W];
      wire signed [COARSE_W-1:0] b_re = previous_symbol_reg[pol][0+:COARSE_W];
      wire signed [COARSE_W-1:0] b_im = previous_symbol_reg[pol][COARSE_W+:COARSE_W];
      wire signed [PRODUCT_W-1:0] product_re = a_re * b_re + a_im * b_im;
      wire signed [PRODUCT_W-1:0] product_im = conjugate ? a_re * b_im - a_im * b_re
                                                          : a_im * b_re - a_re * b_im;
      // The four low bits are dropped by the shift.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [PRODUCT_W-1:0] kept_re = product_re >>> 4;
      wire signed [PRODUCT_W-1:0] kept_im = product_im >>> 4;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (select_valid_reg) begin
          previous_symbol_reg[pol] <= current;
          previous_code_reg[pol]   <= select_code_reg[pol];
        end
        scaled_re_reg[pol] <= kept_re[SCALED_W-1:0];
        scaled_im_reg[pol] <= kept_im[SCALED_W-1:0];
        step_reg[pol] <= quadrant(select_code_reg[pol]) - quadrant(previous_code_reg[pol]);
      end
    end
  endgenerate

  // Stage 3: rotate by the reference step and accumulate
  reg accum_valid_reg;
  reg [COUNT_W-1:0] accum_terms_reg;
  reg signed [ACCUM_W-1:0] sum_re_reg[0:`PKD_POLS-1];
  reg signed [ACCUM_W-1:0] sum_im_reg[0:`PKD_POLS-1];
  reg [ENERGY_W-1:0] energy_reg[0:`PKD_POLS-1];

  always @(posedge clk) begin
    if (!aresetn) begin
      accum_valid_reg <= 1'b0;
    end else begin
      accum_valid_reg <= confirming & product_valid_reg & product_last_reg;
    end
  end

  always @(posedge clk) begin
    accum_terms_reg <= product_terms_reg;
  end

  generate
    for (pol = 0; pol < `PKD_POLS; pol = pol + 1) begin : g_accum
      wire signed [ACCUM_W-1:0] wide_re = {
        {(ACCUM_W - SCALED_W) {scaled_re_reg[pol][SCALED_W-1]}}, scaled_re_reg[pol]
      };
      wire signed [ACCUM_W-1:0] wide_im = {
        {(ACCUM_W - SCALED_W) {scaled_im_reg[pol][SCALED_W-1]}}, scaled_im_reg[pol]
      };
      reg signed [ACCUM_W-1:0] term_re;
      reg signed [ACCUM_W-1:0] term_im;

      always @* begin
        case (step_reg[pol])
          2'd0: begin
            term_re = wide_re;
            term_im = wide_im;
          end
          2'd1: begin
            term_re = wide_im;
            term_im = -wide_re;
          end
          2'd2: begin
            term_re = -wide_re;
            term_im = -wide_im;
          end
          default: begin
            term_re = -wide_im;
            term_im = wide_re;
          end
        endcase
      end

      // The energy adds both squares to the running sum in one product tree.
      wire signed [2*SCALED_W-1:0] square_re = scaled_re_reg[pol] * scaled_re_reg[pol];
      wire signed [2*SCALED_W-1:0] square_im = scaled_im_reg[pol] * scaled_im_reg[pol];
      wire [ENERGY_W-1:0] energy_next = energy_reg[pol] + $unsigned(
          square_re
      ) + $unsigned(
          square_im
      );

      always @(posedge clk) begin
        if (start_confirm) begin
          sum_re_reg[pol] <= {ACCUM_W{1'b0}};
          sum_im_reg[pol] <= {ACCUM_W{1'b0}};
          energy_reg[pol] <= {ENERGY_W{1'b0}};
        end else if (product_valid_reg) begin
          sum_re_reg[pol] <= sum_re_reg[pol] + term_re;
          sum_im_reg[pol] <= sum_im_reg[pol] + term_im;
          energy_reg[pol] <= energy_next;
        end
      end
    end
  endgenerate

  // Stage 4: correlation energy and reference-scaled received energy
  reg final_valid_reg;
  reg [SQUARE_W-1:0] corr_energy_reg[0:`PKD_POLS-1];
  reg [TOTAL_W-1:0] total_energy_reg[0:`PKD_POLS-1];
  // One kept copy of the threshold for each polarization's product, apart
  // from the correlator's own copy, to keep the fan-out of each bit small.
  (* keep *) reg [15:0] threshold_reg[0:`PKD_POLS-1];

  always @(posedge clk) begin
    if (!aresetn) begin
      final_valid_reg <= 1'b0;
    end else begin
      final_valid_reg <= confirming & accum_valid_reg;
    end
  end

  integer threshold_copy;

  always @(posedge clk) begin
    for (threshold_copy = 0; threshold_copy < `PKD_POLS; threshold_copy = threshold_copy + 1) begin
      threshold_reg[threshold_copy] <= sync_threshold;
    end
  end

  generate
    for (pol = 0; pol < `PKD_POLS; pol = pol + 1) begin : g_final
      always @(posedge clk) begin
        corr_energy_reg[pol]  <= sum_re_reg[pol] * sum_re_reg[pol] + sum_im_reg[pol] * sum_im_reg[pol];
        total_energy_reg[pol] <= energy_reg[pol] * accum_terms_reg;
      end
    end
  endgenerate

  // Stage 5: normalized test
  reg                 verdict_valid_reg;
  reg [`PKD_POLS-1:0] verdict_pass_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      verdict_valid_reg <= 1'b0;
    end else begin
      verdict_valid_reg <= confirming & final_valid_reg;
    end
  end

  generate
    for (pol = 0; pol < `PKD_POLS; pol = pol + 1) begin : g_verdict
      wire [SQUARE_W+2:0] scaled_corr = {corr_energy_reg[pol], 3'b000};
      // Bits below NORM_SHIFT are truncated, as the normalized test states.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [TOTAL_W-1:0] total = total_energy_reg[pol];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [15:0] reduced = total[NORM_SHIFT+:16];
      wire [31:0] bound = threshold_reg[pol] * reduced;
      always @(posedge clk) begin
        verdict_pass_reg[pol] <= (scaled_corr >= {3'b000, bound});
      end
    end
  endgenerate

  // ==========================================================================
  // Lock: expected training peaks
  // ==========================================================================
  reg expect_pending_reg;
  reg [SYM_COUNT_W-1:0] expect_symbol_reg;
  reg check_valid_reg;
  reg check_hit_reg;

  wire [LANES-1:0] locked_first = first_now[hypothesis_reg];
  wire [LANES-1:0] locked_second = second_now[hypothesis_reg];
  wire [POS_W-1:0] expect_lane = expect_symbol_reg[POS_W-1:0];
  wire expect_row = pass_valid & expect_pending_reg &
                    (pass_row == expect_symbol_reg[SYM_COUNT_W-1:POS_W]);

  always @(posedge clk) begin
    if (!aresetn) begin
      expect_pending_reg <= 1'b0;
      check_valid_reg    <= 1'b0;
    end else begin
      check_valid_reg <= locked & expect_row;
      if (expect_valid) begin
        expect_pending_reg <= 1'b1;
      end else if (expect_row | ~locked) begin
        expect_pending_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (expect_valid) begin
      expect_symbol_reg <= expect_symbol;
    end
    check_hit_reg <= locked_first[expect_lane] & locked_second[expect_lane];
  end

  wire [3:0] miss_limit = (sync_miss_limit == 4'd0) ? 4'd1 : sync_miss_limit;
  wire [3:0] miss_next = miss_reg + 1'b1;
  wire frame_lost = locked & check_valid_reg & ~check_hit_reg & (miss_next >= miss_limit);

  // ==========================================================================
  // State machine
  // ==========================================================================
  wire hunt_event = (state_reg == STATE_HUNT) & sync_enable & event_valid_reg;
  assign start_confirm = hunt_event & event_match_reg & accepted & ~flip_unlocked;
  wire confirm_done = confirming & verdict_valid_reg;
  wire confirm_pass = &verdict_pass_reg;
  wire leave_lock = locked & (~sync_enable | frame_lost);

  reg [1:0] state_next;

  always @* begin
    state_next = state_reg;
    if (~sync_enable | leave_lock) begin
      state_next = STATE_HUNT;
    end else if (confirming & flip_unlocked) begin
      state_next = STATE_HUNT;
    end else if (confirm_done) begin
      state_next = confirm_pass ? STATE_LOCK : STATE_HUNT;
    end else if (start_confirm) begin
      state_next = STATE_CONFIRM;
    end
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      state_reg      <= STATE_HUNT;
      hypothesis_reg <= 2'd0;
      xy_offset_reg  <= 4'd0;
      lof_reg        <= 1'b0;
      gen_reg        <= {`PKD_GEN_W{1'b0}};
      miss_reg       <= 4'd0;
      arm_reg        <= 1'b0;
    end else begin
      state_reg <= state_next;
      lof_reg   <= leave_lock;
      arm_reg   <= confirm_done & confirm_pass & sync_enable & ~flip_unlocked;
      if (leave_lock) begin
        gen_reg <= gen_reg + 1'b1;
      end
      if (~sync_enable) begin
        xy_offset_reg <= 4'd0;
      end else if (hunt_event) begin
        xy_offset_reg <= event_match_reg ? 4'd0 : {event_delta_reg[2], event_delta_reg};
      end
      if (start_confirm) begin
        hypothesis_reg <= event_hyp_reg;
      end
      if (~locked) begin
        miss_reg <= 4'd0;
      end else if (check_valid_reg) begin
        miss_reg <= check_hit_reg ? 4'd0 : miss_next;
      end
    end
  end

  always @(posedge clk) begin
    arm_symbol_reg <= lock_symbol_reg;
  end

  assign sync_state      = state_reg;
  assign sync_hypothesis = hypothesis_reg;
  assign sync_xy_offset  = xy_offset_reg;
  assign sync_lof        = lof_reg;
  assign lock_gen        = gen_reg;
  assign arm_valid       = arm_reg;
  assign arm_symbol      = arm_symbol_reg;

endmodule
