// ============================================================================
// pkd_sync_corr.v : row packer and training correlator
// ============================================================================
`include "pkd_defines.vh"

module pkd_sync_corr #(
    parameter LANES = 16,
    parameter SYM_COUNT_W = 20,
    parameter [2*`PKD_TRAIN_LEN-1:0] STEPS_X = {2 * `PKD_TRAIN_LEN{1'b0}},
    parameter [2*`PKD_TRAIN_LEN-1:0] STEPS_Y = {2 * `PKD_TRAIN_LEN{1'b0}}
) (
    input  wire                                      clk,
    input  wire                                      aresetn,
    input  wire                                      beat_valid,
    input  wire [                         LANES-1:0] beat_lane_valid,
    input  wire [                 $clog2(LANES)-1:0] beat_head,
    // Only the row part of the symbol index and the top bits of each component
    // are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                   SYM_COUNT_W-1:0] beat_symbol,
    input  wire [`PKD_POLS*LANES*`PKD_SYM_CPX_W-1:0] beat_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                              15:0] sync_threshold,
    output wire                                      row_valid,
    output wire [     SYM_COUNT_W-$clog2(LANES)-1:0] row_index,
    output wire [            `PKD_POLS*LANES*14-1:0] row_coarse,
    output wire                                      pass_valid,
    output wire [     SYM_COUNT_W-$clog2(LANES)-1:0] pass_row,
    output wire [                       8*LANES-1:0] pass_bits
);

  // ==========================================================================
  // Widths and constants
  // ==========================================================================
  localparam POS_W = $clog2(LANES);
  localparam ROW_W = SYM_COUNT_W - POS_W;
  localparam SYM_W = `PKD_SYM_W;
  localparam CPX_W = `PKD_SYM_CPX_W;
  localparam COARSE_W = 7;
  localparam COARSE_CPX_W = 2 * COARSE_W;
  localparam COARSE_SHIFT = SYM_W - COARSE_W;
  localparam PRODUCT_W = 2 * COARSE_W + 1;
  localparam ROTATED_W = PRODUCT_W + 1;
  localparam TERMS = `PKD_TRAIN_LEN - 1;
  localparam COUNT_W = 6;
  localparam SUM_W = 8;
  localparam ENERGY_W = 13;
  localparam HIST_ROWS = (TERMS - 1 + LANES - 1) / LANES + 1;
  localparam HIST_W = HIST_ROWS * LANES;
  localparam integer PRIME_ROWS = `PKD_TRAIN_LEN / LANES;
  localparam SCALE_W = 13;
  localparam [SCALE_W-1:0] THRESHOLD_SCALE = 13'd7938;
  localparam [15+SCALE_W:0] LIMIT_ROUND = {{SCALE_W{1'b0}}, 16'hFFFF};

  // Pass bit order ((output * 2 + training) * 2 + conjugate) * LANES + lane
  localparam OUTPUTS = `PKD_POLS;

  function [COUNT_W-1:0] count_ones;
    input [TERMS-1:0] bits;
    reg [3:0] group_count[0:7];
    reg [COUNT_W-1:0] total;
    integer group;
    integer bit_index;
    begin
      for (group = 0; group < 8; group = group + 1) begin
        group_count[group] = 4'd0;
        for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
          if (group * 8 + bit_index < TERMS) begin
            group_count[group] = group_count[group] + {3'd0, bits[group*8+bit_index]};
          end
        end
      end
      total = ({2'd0, group_count[0]} + {2'd0, group_count[1]}) +
              ({2'd0, group_count[2]} + {2'd0, group_count[3]}) +
              (({2'd0, group_count[4]} + {2'd0, group_count[5]}) +
               ({2'd0, group_count[6]} + {2'd0, group_count[7]}));
      count_ones = total;
    end
  endfunction

  // These functions only build constant tables at elaboration, so
  // their bodies are left out of line and branch coverage.
  /* verilator coverage_off */
  function integer odd_steps;
    input [2*`PKD_TRAIN_LEN-1:0] steps;
    integer k;
    begin
      odd_steps = 0;
      for (k = 1; k <= TERMS; k = k + 1) begin
        odd_steps = odd_steps + steps[2*k];
      end
    end
  endfunction
  /* verilator coverage_on */

  genvar lane;
  genvar out;
  genvar train;
  genvar term;

  // ==========================================================================
  // Threshold
  // ==========================================================================
  reg [15:0] threshold_reg;
  reg [SCALE_W-1:0] limit_reg;
  // The low half is the fraction that the ceiling rounds up.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15+SCALE_W:0] limit_product = threshold_reg * THRESHOLD_SCALE + LIMIT_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    threshold_reg <= sync_threshold;
    limit_reg     <= limit_product[16+:SCALE_W];
  end

  // ==========================================================================
  // Row packer
  // ==========================================================================
  // A beat finishes the row of its head lane when it holds lane LANES - 1.
  // Lanes before the head belong to the next row and wait in pending_reg.
  wire [OUTPUTS*LANES*COARSE_CPX_W-1:0] beat_coarse;
  wire [OUTPUTS*LANES*COARSE_CPX_W-1:0] row_next;
  reg [OUTPUTS*LANES*COARSE_CPX_W-1:0] pending_reg;
  reg [OUTPUTS*LANES*COARSE_CPX_W-1:0] row_reg;
  reg row_valid_reg;
  reg [ROW_W-1:0] row_index_reg;
  reg row_primed_reg;
  reg primed_reg;

  wire row_done = beat_valid & beat_lane_valid[LANES-1];
  wire [ROW_W-1:0] beat_row = beat_symbol[SYM_COUNT_W-1:POS_W];
  wire row_primed = primed_reg | (beat_row >= PRIME_ROWS[ROW_W-1:0]);

  generate
    for (out = 0; out < OUTPUTS; out = out + 1) begin : g_pack_out
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_pack_lane
        localparam integer IN_OFFSET = (out * LANES + lane) * CPX_W;
        localparam integer OFFSET = (out * LANES + lane) * COARSE_CPX_W;
        wire from_beat = beat_lane_valid[lane] & (lane >= beat_head);

        assign beat_coarse[OFFSET+:COARSE_CPX_W] = {
          beat_data[IN_OFFSET+SYM_W+COARSE_SHIFT+:COARSE_W],
          beat_data[IN_OFFSET+COARSE_SHIFT+:COARSE_W]
        };
        assign row_next[OFFSET+:COARSE_CPX_W] = from_beat ? beat_coarse[OFFSET+:COARSE_CPX_W]
                                                          : pending_reg[OFFSET+:COARSE_CPX_W];

        always @(posedge clk) begin
          if (beat_valid & beat_lane_valid[lane]) begin
            pending_reg[OFFSET+:COARSE_CPX_W] <= beat_coarse[OFFSET+:COARSE_CPX_W];
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!aresetn) begin
      row_valid_reg <= 1'b0;
      primed_reg    <= 1'b0;
    end else begin
      row_valid_reg <= row_done;
      if (row_done & row_primed) begin
        primed_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (row_done) begin
      row_reg        <= row_next;
      row_index_reg  <= beat_row;
      row_primed_reg <= row_primed;
    end
  end

  assign row_valid  = row_valid_reg;
  assign row_index  = row_index_reg;
  assign row_coarse = row_reg;

  // ==========================================================================
  // Differential products and their signs
  // ==========================================================================
  // Signs are kept as 1 for a negative part. The newest row sits at the top
  // of each history, so a higher index is a later symbol.
  reg [COARSE_CPX_W-1:0] last_reg        [0:OUTPUTS-1];
  reg [      HIST_W-1:0] sign_re_reg     [0:OUTPUTS-1];
  reg [      HIST_W-1:0] sign_im_reg     [0:OUTPUTS-1];
  reg                    sign_valid_reg;
  reg [       ROW_W-1:0] sign_row_reg;
  reg                    sign_primed_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      sign_valid_reg <= 1'b0;
    end else begin
      sign_valid_reg <= row_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (row_valid_reg) begin
      sign_row_reg    <= row_index_reg;
      sign_primed_reg <= row_primed_reg;
    end
  end

  generate
    for (out = 0; out < OUTPUTS; out = out + 1) begin : g_diff_out
      wire [LANES-1:0] row_sign_re;
      wire [LANES-1:0] row_sign_im;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_diff_lane
        localparam integer OFFSET = (out * LANES + lane) * COARSE_CPX_W;
        wire [COARSE_CPX_W-1:0] earlier;
        if (lane == 0) begin : g_first
          assign earlier = last_reg[out];
        end else begin : g_rest
          assign earlier = row_reg[OFFSET-COARSE_CPX_W+:COARSE_CPX_W];
        end

        wire signed [ COARSE_W-1:0] a_re = row_reg[OFFSET+:COARSE_W];
        wire signed [ COARSE_W-1:0] a_im = row_reg[OFFSET+COARSE_W+:COARSE_W];
        wire signed [ COARSE_W-1:0] b_re = earlier[0+:COARSE_W];
        wire signed [ COARSE_W-1:0] b_im = earlier[COARSE_W+:COARSE_W];
        wire signed [PRODUCT_W-1:0] product_re = a_re * b_re + a_im * b_im;
        wire signed [PRODUCT_W-1:0] product_im = a_im * b_re - a_re * b_im;
        wire signed [ROTATED_W-1:0] rotated_re = product_re - product_im;
        wire signed [ROTATED_W-1:0] rotated_im = product_re + product_im;

        assign row_sign_re[lane] = rotated_re[ROTATED_W-1];
        assign row_sign_im[lane] = rotated_im[ROTATED_W-1];
      end

      always @(posedge clk) begin
        if (row_valid_reg) begin
          last_reg[out] <= row_reg[(out*LANES+LANES-1)*COARSE_CPX_W+:COARSE_CPX_W];
          sign_re_reg[out] <= {row_sign_re, sign_re_reg[out][HIST_W-1:LANES]};
          sign_im_reg[out] <= {row_sign_im, sign_im_reg[out][HIST_W-1:LANES]};
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Correlation counts
  // ==========================================================================
  // Each reference step is a power of j, so rotating a hard-limited product
  // only swaps and inverts its sign bits. Steps of even power form part A and
  // steps of odd power part B, and the plain and conjugate sums are A + B and
  // A - B. The counts below are the negative terms of each part.
  reg               count_valid_reg;
  reg [  ROW_W-1:0] count_row_reg;
  reg               count_primed_reg;
  reg [COUNT_W-1:0] count_reg        [0:OUTPUTS*2*LANES*4-1];

  always @(posedge clk) begin
    if (!aresetn) begin
      count_valid_reg <= 1'b0;
    end else begin
      count_valid_reg <= sign_valid_reg;
    end
  end

  always @(posedge clk) begin
    count_row_reg    <= sign_row_reg;
    count_primed_reg <= sign_primed_reg;
  end

  generate
    for (out = 0; out < OUTPUTS; out = out + 1) begin : g_count_out
      for (train = 0; train < 2; train = train + 1) begin : g_count_train
        localparam [2*`PKD_TRAIN_LEN-1:0] STEPS = (train == 0) ? STEPS_X : STEPS_Y;
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_count_lane
          localparam integer SLOT = ((out * 2 + train) * LANES + lane) * 4;
          localparam integer LAST = (HIST_ROWS - 1) * LANES + lane;
          wire [TERMS-1:0] even_re;
          wire [TERMS-1:0] even_im;
          wire [TERMS-1:0] odd_re;
          wire [TERMS-1:0] odd_im;

          for (term = 1; term <= TERMS; term = term + 1) begin : g_term
            localparam integer POSITION = LAST - TERMS + term;
            localparam [1:0] STEP = STEPS[2*term+:2];
            wire negative_re = sign_re_reg[out][POSITION];
            wire negative_im = sign_im_reg[out][POSITION];
            if (STEP == 2'd0) begin : g_step0
              assign even_re[term-1] = negative_re;
              assign even_im[term-1] = negative_im;
              assign odd_re[term-1]  = 1'b0;
              assign odd_im[term-1]  = 1'b0;
            end else if (STEP == 2'd1) begin : g_step1
              assign even_re[term-1] = 1'b0;
              assign even_im[term-1] = 1'b0;
              assign odd_re[term-1]  = negative_im;
              assign odd_im[term-1]  = ~negative_re;
            end else if (STEP == 2'd2) begin : g_step2
              assign even_re[term-1] = ~negative_re;
              assign even_im[term-1] = ~negative_im;
              assign odd_re[term-1]  = 1'b0;
              assign odd_im[term-1]  = 1'b0;
            end else begin : g_step3
              assign even_re[term-1] = 1'b0;
              assign even_im[term-1] = 1'b0;
              assign odd_re[term-1]  = ~negative_im;
              assign odd_im[term-1]  = negative_re;
            end
          end

          always @(posedge clk) begin
            count_reg[SLOT+0] <= count_ones(even_re);
            count_reg[SLOT+1] <= count_ones(even_im);
            count_reg[SLOT+2] <= count_ones(odd_re);
            count_reg[SLOT+3] <= count_ones(odd_im);
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Peak test
  // ==========================================================================
  reg               pass_valid_reg;
  reg [  ROW_W-1:0] pass_row_reg;
  reg [8*LANES-1:0] pass_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      pass_valid_reg <= 1'b0;
    end else begin
      pass_valid_reg <= count_valid_reg;
    end
  end

  always @(posedge clk) begin
    pass_row_reg <= count_row_reg;
  end

  generate
    for (out = 0; out < OUTPUTS; out = out + 1) begin : g_test_out
      for (train = 0; train < 2; train = train + 1) begin : g_test_train
        localparam [2*`PKD_TRAIN_LEN-1:0] STEPS = (train == 0) ? STEPS_X : STEPS_Y;
        localparam integer ODD = odd_steps(STEPS);
        localparam integer EVEN = TERMS - ODD;
        localparam integer DIFFERENCE_VALUE = EVEN - ODD;
        localparam signed [SUM_W-1:0] ALL = TERMS;
        localparam signed [SUM_W-1:0] DIFFERENCE = DIFFERENCE_VALUE[SUM_W-1:0];
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_test_lane
          localparam integer SLOT = ((out * 2 + train) * LANES + lane) * 4;
          localparam integer PLAIN_BIT = ((out * 2 + train) * 2 + 0) * LANES + lane;
          localparam integer CONJ_BIT = ((out * 2 + train) * 2 + 1) * LANES + lane;
          wire signed [SUM_W-1:0] even_re = {2'd0, count_reg[SLOT+0]};
          wire signed [SUM_W-1:0] even_im = {2'd0, count_reg[SLOT+1]};
          wire signed [SUM_W-1:0] odd_re = {2'd0, count_reg[SLOT+2]};
          wire signed [SUM_W-1:0] odd_im = {2'd0, count_reg[SLOT+3]};

          // A part holding n terms with c negative sums to n - 2c.
          wire signed [SUM_W-1:0] plain_re = ALL - ((even_re + odd_re) <<< 1);
          wire signed [SUM_W-1:0] plain_im = ALL - ((even_im + odd_im) <<< 1);
          wire signed [SUM_W-1:0] conj_re = DIFFERENCE - ((even_re - odd_re) <<< 1);
          wire signed [SUM_W-1:0] conj_im = DIFFERENCE - ((even_im - odd_im) <<< 1);
          wire [ENERGY_W-1:0] plain_energy = plain_re * plain_re + plain_im * plain_im;
          wire [ENERGY_W-1:0] conj_energy = conj_re * conj_re + conj_im * conj_im;

          always @(posedge clk) begin
            pass_reg[PLAIN_BIT] <= count_primed_reg & (plain_energy >= limit_reg);
            pass_reg[CONJ_BIT]  <= count_primed_reg & (conj_energy >= limit_reg);
          end
        end
      end
    end
  endgenerate

  assign pass_valid = pass_valid_reg;
  assign pass_row   = pass_row_reg;
  assign pass_bits  = pass_reg;

endmodule
