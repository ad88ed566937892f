// ============================================================================
// pkd_farrow.v : cubic Farrow interpolator, both polarizations
// ============================================================================
`include "pkd_defines.vh"

module pkd_farrow #(
    parameter SAMPLES  = 32,
    parameter OUT_MAX  = 31,
    parameter STEP_MIN = 24'h43C000
) (
    input  wire                                        clk,
    input  wire                                        aresetn,
    input  wire                                        s_valid,
    input  wire [`PKD_POLS*SAMPLES*`PKD_SMP_CPX_W-1:0] s_data,
    input  wire [                       2*OUT_MAX-1:0] in_select,
    input  wire [                      12*OUT_MAX-1:0] in_mu,
    output wire [`PKD_POLS*OUT_MAX*`PKD_SMP_CPX_W-1:0] out_data
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam SMP_W = `PKD_SMP_W;
  localparam CPX_W = `PKD_SMP_CPX_W;
  localparam HISTORY = 3;
  localparam WINDOW = SAMPLES + HISTORY;
  localparam COMPONENTS = 2 * `PKD_POLS;
  localparam W12_W = 14;
  localparam W3_W = 13;
  localparam BRANCH_W = SMP_W + 2 * W12_W + W3_W;
  localparam SELECT_W = 2;
  localparam MU_W = 12;
  localparam FRAC_W = 22;

  genvar comp;
  genvar index;
  genvar k;

  generate
    for (comp = 0; comp < COMPONENTS; comp = comp + 1) begin : g_comp
      // Component comp is I (even) or Q (odd) of polarization comp / 2.
      localparam POL = comp / 2;
      localparam PART = comp % 2;

      // ======================================================================
      // Sample window with three samples of history
      // ======================================================================
      reg [SMP_W-1:0] history_reg[0:HISTORY-1];
      reg [SMP_W-1:0] window_reg [ 0:WINDOW-1];

      for (index = 0; index < HISTORY; index = index + 1) begin : g_history
        wire [SMP_W-1:0] newest = s_data[((POL*SAMPLES)+SAMPLES-HISTORY+index)*CPX_W+PART*SMP_W+:SMP_W];

        always @(posedge clk) begin
          if (!aresetn) begin
            history_reg[index] <= {SMP_W{1'b0}};
          end else if (s_valid) begin
            history_reg[index] <= newest;
          end
        end

        always @(posedge clk) begin
          window_reg[index] <= history_reg[index];
        end
      end

      for (index = 0; index < SAMPLES; index = index + 1) begin : g_window
        always @(posedge clk) begin
          window_reg[HISTORY+index] <= s_data[((POL*SAMPLES)+index)*CPX_W+PART*SMP_W+:SMP_W];
        end
      end

      // ======================================================================
      // Branch filters at every base position
      // ======================================================================
      reg [BRANCH_W-1:0] branch_reg[0:SAMPLES-1];

      for (index = 0; index < SAMPLES; index = index + 1) begin : g_branch
        wire signed [W12_W-1:0] earlier = {
          {(W12_W - SMP_W) {window_reg[index][SMP_W-1]}}, window_reg[index]
        };
        wire signed [W12_W-1:0] center = {
          {(W12_W - SMP_W) {window_reg[index+1][SMP_W-1]}}, window_reg[index+1]
        };
        wire signed [W12_W-1:0] later = {
          {(W12_W - SMP_W) {window_reg[index+2][SMP_W-1]}}, window_reg[index+2]
        };
        wire signed [W12_W-1:0] latest = {
          {(W12_W - SMP_W) {window_reg[index+3][SMP_W-1]}}, window_reg[index+3]
        };

        wire signed [W12_W-1:0] w1 = (later <<< 2) + (later <<< 1) - (earlier <<< 1) - center -
            (center <<< 1) - latest;
        wire signed [W12_W-1:0] w2 = earlier + (earlier <<< 1) + later + (later <<< 1) -
            (center <<< 2) - (center <<< 1);
        // w3 fits in 13 bits for every 10-bit input.
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [W12_W-1:0] w3 = center + (center <<< 1) + latest - earlier - later - (later <<< 1);

        /* verilator lint_on UNUSEDSIGNAL */

        always @(posedge clk) begin
          branch_reg[index] <= {w3[W3_W-1:0], w2, w1, window_reg[index+1]};
        end
      end

      // ======================================================================
      // Base selection and Horner evaluation per output
      // ======================================================================
      for (k = 0; k < OUT_MAX; k = k + 1) begin : g_output
        localparam BASE_FIRST = (k * STEP_MIN) >> FRAC_W;
        localparam CAND_0 = (BASE_FIRST > SAMPLES - 1) ? SAMPLES - 1 : BASE_FIRST;
        localparam CAND_1 = (BASE_FIRST + 1 > SAMPLES - 1) ? SAMPLES - 1 : BASE_FIRST + 1;
        localparam CAND_2 = (BASE_FIRST + 2 > SAMPLES - 1) ? SAMPLES - 1 : BASE_FIRST + 2;

        wire [SELECT_W-1:0] select = in_select[k*SELECT_W+:SELECT_W];
        wire [BRANCH_W-1:0] chosen = (select == 2'd0) ? branch_reg[CAND_0] :
                                     (select == 2'd1) ? branch_reg[CAND_1] :
                                     branch_reg[CAND_2];
        reg [BRANCH_W-1:0] chosen_reg;
        reg [MU_W-1:0] mu_reg;

        always @(posedge clk) begin
          chosen_reg <= chosen;
          mu_reg     <= in_mu[k*MU_W+:MU_W];
        end

        wire [SMP_W-1:0] y;

        pkd_farrow_horner u_horner (
            .clk(clk),
            .w0 (chosen_reg[0+:SMP_W]),
            .w1 (chosen_reg[SMP_W+:W12_W]),
            .w2 (chosen_reg[SMP_W+W12_W+:W12_W]),
            .w3 (chosen_reg[SMP_W+2*W12_W+:W3_W]),
            .mu (mu_reg),
            .y  (y)
        );

        assign out_data[((POL*OUT_MAX)+k)*CPX_W+PART*SMP_W+:SMP_W] = y;
      end
    end
  endgenerate

endmodule
