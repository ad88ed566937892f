// ============================================================================
// pkd_em_lane.v : prior and three EM iterations of one lane
// ============================================================================
`include "pkd_defines.vh"

module pkd_em_lane #(
    parameter LANE = 0,
    parameter MK_W = 30
) (
    input  wire                      clk,
    input  wire [               7:0] block_ofs,
    input  wire                      split,
    input  wire [               3:0] split_lane,
    input  wire [    `PKD_REC_W-1:0] rec_head,
    input  wire [    `PKD_REC_W-1:0] rec_next,
    input  wire [`PKD_SYM_CPX_W-1:0] symbol_x,
    input  wire [`PKD_SYM_CPX_W-1:0] symbol_y,
    // due three cycles after the record
    input  wire                      known,
    input  wire [               1:0] known_code_x,
    input  wire [               1:0] known_code_y,
    input  wire [              19:0] scale_head,
    input  wire [              19:0] scale_next,
    // due four cycles after the record
    input  wire [               1:0] format,
    input  wire [               1:0] cand,
    input  wire [               1:0] iter,
    // due eight, 26 and 44 cycles after the record
    input  wire [       15*MK_W-1:0] mk_head_1,
    input  wire [       15*MK_W-1:0] mk_next_1,
    input  wire [       15*MK_W-1:0] mk_head_2,
    input  wire [       15*MK_W-1:0] mk_next_2,
    input  wire [       15*MK_W-1:0] mk_head_3,
    input  wire [       15*MK_W-1:0] mk_next_3,
    // 58 cycles after the record
    output wire [  `PKD_PHASE_W-1:0] phase_x,
    output wire [  `PKD_PHASE_W-1:0] phase_y,
    output wire [`PKD_SYM_CPX_W-1:0] symbol_out_x,
    output wire [`PKD_SYM_CPX_W-1:0] symbol_out_y
);

  // ==========================================================================
  // Widths and delays
  // ==========================================================================
  localparam PHASE_W = `PKD_PHASE_W;
  localparam CPX_W = `PKD_SYM_CPX_W;
  localparam VAR_W = 18;
  localparam TURN_W = 15;
  localparam SYMBOL_DELAY = 4;
  localparam VAR_DELAY = 10;
  localparam ITERATIONS = 3;

  // ==========================================================================
  // Prior
  // ==========================================================================
  wire use_next;
  wire [PHASE_W-1:0] mean_x;
  wire [PHASE_W-1:0] mean_y;
  wire [VAR_W-1:0] var_norm;
  wire [TURN_W-1:0] var_turn;

  pkd_em_prior #(
      .LANE(LANE)
  ) u_prior (
      .clk       (clk),
      .block_ofs (block_ofs),
      .split     (split),
      .split_lane(split_lane),
      .rec_head  (rec_head),
      .rec_next  (rec_next),
      .use_next  (use_next),
      .mean_x    (mean_x),
      .mean_y    (mean_y),
      .var_norm  (var_norm),
      .var_turn  (var_turn)
  );

  // ==========================================================================
  // Alignment to the first iteration
  // ==========================================================================
  reg [2*CPX_W-1:0] symbol_reg[0:SYMBOL_DELAY-1];
  reg [VAR_W+TURN_W-1:0] var_reg[0:VAR_DELAY-1];
  integer stage;

  always @(posedge clk) begin
    symbol_reg[0] <= {symbol_y, symbol_x};
    for (stage = 1; stage < SYMBOL_DELAY; stage = stage + 1) begin
      symbol_reg[stage] <= symbol_reg[stage-1];
    end
    var_reg[0] <= {var_norm, var_turn};
    for (stage = 1; stage < VAR_DELAY; stage = stage + 1) begin
      var_reg[stage] <= var_reg[stage-1];
    end
  end

  reg known_reg;
  reg [1:0] known_code_x_reg;
  reg [1:0] known_code_y_reg;

  always @(posedge clk) begin
    known_reg        <= known;
    known_code_x_reg <= known_code_x;
    known_code_y_reg <= known_code_y;
  end

  // The top registers the scales in the same stage as the codes above.
  wire [19:0] scale = use_next ? scale_next : scale_head;
  wire [2*CPX_W-1:0] symbol_first = symbol_reg[SYMBOL_DELAY-1];
  wire [VAR_W+TURN_W-1:0] var_first = var_reg[VAR_DELAY-1];

  // ==========================================================================
  // Iteration chains, one per polarization
  // ==========================================================================
  wire [15*MK_W-1:0] mk_head[0:ITERATIONS-1];
  wire [15*MK_W-1:0] mk_next[0:ITERATIONS-1];

  assign mk_head[0] = mk_head_1;
  assign mk_next[0] = mk_next_1;
  assign mk_head[1] = mk_head_2;
  assign mk_next[1] = mk_next_2;
  assign mk_head[2] = mk_head_3;
  assign mk_next[2] = mk_next_3;

  wire [PHASE_W-1:0] chain_theta_x[0:ITERATIONS];
  wire [PHASE_W-1:0] chain_theta_y[0:ITERATIONS];

  assign chain_theta_x[0] = mean_x;
  assign chain_theta_y[0] = mean_y;

  genvar pass;
  generate
    for (pass = 0; pass < ITERATIONS; pass = pass + 1) begin : g_pass
      wire [1:0] in_iter;
      wire [1:0] in_format;
      wire [1:0] in_cand;
      wire [PHASE_W-1:0] in_mu_x;
      wire [PHASE_W-1:0] in_mu_y;
      wire [CPX_W-1:0] in_symbol_x;
      wire [CPX_W-1:0] in_symbol_y;
      wire in_known;
      wire [1:0] in_code_x;
      wire [1:0] in_code_y;
      wire [19:0] in_scale;
      wire in_use_next;
      wire [VAR_W-1:0] in_var;
      wire [TURN_W-1:0] in_var_turn;

      // Both chains carry the same lane context, so the Y chain's copy is
      // left unread.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [1:0] out_iter;
      wire [1:0] out_format;
      wire [1:0] out_cand;
      wire [PHASE_W-1:0] out_mu_x;
      wire [PHASE_W-1:0] out_mu_y;
      wire [CPX_W-1:0] out_symbol_x;
      wire [CPX_W-1:0] out_symbol_y;
      wire out_known;
      wire out_known_y;
      wire [1:0] out_code_x;
      wire [1:0] out_code_y;
      wire [19:0] out_scale;
      wire [19:0] out_scale_y;
      wire out_use_next;
      wire out_use_next_y;
      wire [VAR_W-1:0] out_var;
      wire [VAR_W-1:0] out_var_y;
      wire [TURN_W-1:0] out_var_turn;
      wire [TURN_W-1:0] out_var_turn_y;
      wire [1:0] out_iter_y;
      wire [1:0] out_format_y;
      wire [1:0] out_cand_y;
      /* verilator lint_on UNUSEDSIGNAL */

      if (pass == 0) begin : g_first
        assign in_iter     = iter;
        assign in_format   = format;
        assign in_cand     = cand;
        assign in_mu_x     = mean_x;
        assign in_mu_y     = mean_y;
        assign in_symbol_x = symbol_first[CPX_W-1:0];
        assign in_symbol_y = symbol_first[2*CPX_W-1:CPX_W];
        assign in_known    = known_reg;
        assign in_code_x   = known_code_x_reg;
        assign in_code_y   = known_code_y_reg;
        assign in_scale    = scale;
        assign in_use_next = use_next;
        assign in_var      = var_first[VAR_W+TURN_W-1:TURN_W];
        assign in_var_turn = var_first[TURN_W-1:0];
      end else begin : g_later
        assign in_iter     = g_pass[pass-1].out_iter;
        assign in_format   = g_pass[pass-1].out_format;
        assign in_cand     = g_pass[pass-1].out_cand;
        assign in_mu_x     = g_pass[pass-1].out_mu_x;
        assign in_mu_y     = g_pass[pass-1].out_mu_y;
        assign in_symbol_x = g_pass[pass-1].out_symbol_x;
        assign in_symbol_y = g_pass[pass-1].out_symbol_y;
        assign in_known    = g_pass[pass-1].out_known;
        assign in_code_x   = g_pass[pass-1].out_code_x;
        assign in_code_y   = g_pass[pass-1].out_code_y;
        assign in_scale    = g_pass[pass-1].out_scale;
        assign in_use_next = g_pass[pass-1].out_use_next;
        assign in_var      = g_pass[pass-1].out_var;
        assign in_var_turn = g_pass[pass-1].out_var_turn;
      end

      pkd_em_iter #(
          .INDEX(pass + 1),
          .MK_W (MK_W)
      ) u_iter_x (
          .clk         (clk),
          .s_iter      (in_iter),
          .s_format    (in_format),
          .s_cand      (in_cand),
          .s_theta     (chain_theta_x[pass]),
          .s_mu        (in_mu_x),
          .s_symbol    (in_symbol_x),
          .s_known     (in_known),
          .s_known_code(in_code_x),
          .s_scale     (in_scale),
          .s_use_next  (in_use_next),
          .s_var       (in_var),
          .s_var_turn  (in_var_turn),
          .mk_head     (mk_head[pass]),
          .mk_next     (mk_next[pass]),
          .m_iter      (out_iter),
          .m_format    (out_format),
          .m_cand      (out_cand),
          .m_theta     (chain_theta_x[pass+1]),
          .m_mu        (out_mu_x),
          .m_symbol    (out_symbol_x),
          .m_known     (out_known),
          .m_known_code(out_code_x),
          .m_scale     (out_scale),
          .m_use_next  (out_use_next),
          .m_var       (out_var),
          .m_var_turn  (out_var_turn)
      );

      pkd_em_iter #(
          .INDEX(pass + 1),
          .MK_W (MK_W)
      ) u_iter_y (
          .clk         (clk),
          .s_iter      (in_iter),
          .s_format    (in_format),
          .s_cand      (in_cand),
          .s_theta     (chain_theta_y[pass]),
          .s_mu        (in_mu_y),
          .s_symbol    (in_symbol_y),
          .s_known     (in_known),
          .s_known_code(in_code_y),
          .s_scale     (in_scale),
          .s_use_next  (in_use_next),
          .s_var       (in_var),
          .s_var_turn  (in_var_turn),
          .mk_head     (mk_head[pass]),
          .mk_next     (mk_next[pass]),
          .m_iter      (out_iter_y),
          .m_format    (out_format_y),
          .m_cand      (out_cand_y),
          .m_theta     (chain_theta_y[pass+1]),
          .m_mu        (out_mu_y),
          .m_symbol    (out_symbol_y),
          .m_known     (out_known_y),
          .m_known_code(out_code_y),
          .m_scale     (out_scale_y),
          .m_use_next  (out_use_next_y),
          .m_var       (out_var_y),
          .m_var_turn  (out_var_turn_y)
      );
    end
  endgenerate

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign phase_x      = chain_theta_x[ITERATIONS];
  assign phase_y      = chain_theta_y[ITERATIONS];
  assign symbol_out_x = g_pass[ITERATIONS-1].out_symbol_x;
  assign symbol_out_y = g_pass[ITERATIONS-1].out_symbol_y;

endmodule
