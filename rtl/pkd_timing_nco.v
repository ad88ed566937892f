// ============================================================================
// pkd_timing_nco.v : timing NCO, output positions per beat
// ============================================================================
`include "pkd_defines.vh"

module pkd_timing_nco #(
    parameter SAMPLES  = 32,
    parameter OUT_MAX  = 31,
    parameter COUNT_W  = 5,
    parameter STEP_MIN = 24'h43C000
) (
    input  wire                  clk,
    input  wire                  aresetn,
    input  wire                  s_valid,
    input  wire [          23:0] tim_step,
    output wire [   COUNT_W-1:0] out_count,
    output wire [ 2*OUT_MAX-1:0] out_select,
    output wire [12*OUT_MAX-1:0] out_mu
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam STEP_W = 24;
  localparam FRAC_W = 22;
  localparam MU_W = 12;
  localparam PHASE_W = 23;
  localparam POSITION_W = 28;
  localparam CANDIDATE_W = 25;
  localparam SELECT_W = 2;
  localparam BASE_W = POSITION_W - FRAC_W;

  // The three possible output counts of a beat
  localparam COUNT_LOW = OUT_MAX - 2;
  localparam CANDIDATES = 3;
  localparam integer BEAT_SPAN_VALUE = SAMPLES << FRAC_W;
  localparam [POSITION_W-1:0] BEAT_SPAN = BEAT_SPAN_VALUE[POSITION_W-1:0];

  // ==========================================================================
  // Step products, two cycles behind tim_step
  // ==========================================================================
  // These registers follow tim_step in every cycle, reset included, so they
  // hold no state of their own and need no reset.
  reg [STEP_W-1:0] step_reg;

  always @(posedge clk) begin
    step_reg <= tim_step;
  end

  reg [POSITION_W-1:0] offset_reg[0:OUT_MAX-1];
  reg signed [CANDIDATE_W-1:0] advance_reg[0:CANDIDATES-1];

  genvar k;
  genvar c;

  generate
    for (k = 0; k < OUT_MAX; k = k + 1) begin : g_offset
      localparam [POSITION_W-1:0] MULTIPLE = k;

      wire [POSITION_W-1:0] offset_next = MULTIPLE * {{(POSITION_W - STEP_W) {1'b0}}, step_reg};

      always @(posedge clk) begin
        offset_reg[k] <= offset_next;
      end
    end

    for (c = 0; c < CANDIDATES; c = c + 1) begin : g_advance
      localparam integer MULTIPLE_VALUE = COUNT_LOW + c;
      localparam [POSITION_W-1:0] MULTIPLE = MULTIPLE_VALUE[POSITION_W-1:0];

      wire [POSITION_W-1:0] product = MULTIPLE * {{(POSITION_W - STEP_W) {1'b0}}, step_reg};
      // The advance is within one step of zero, so its top bits are spare.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [POSITION_W-1:0] advance_next = product - BEAT_SPAN;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        advance_reg[c] <= advance_next[CANDIDATE_W-1:0];
      end
    end
  endgenerate

  // ==========================================================================
  // Start phase and output count
  // ==========================================================================
  // The three next phases are formed in parallel and the first that is not
  // negative wins, so the loop is one add and a sign test.
  reg [PHASE_W-1:0] phase_reg;
  reg [PHASE_W-1:0] phase_next;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;

  wire signed [CANDIDATE_W-1:0] phase_wide = {{(CANDIDATE_W - PHASE_W) {1'b0}}, phase_reg};
  // A chosen phase lies in [0, step), so its top bits are spare.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CANDIDATE_W-1:0] next_low = phase_wide + advance_reg[0];
  wire signed [CANDIDATE_W-1:0] next_mid = phase_wide + advance_reg[1];
  wire signed [CANDIDATE_W-1:0] next_high = phase_wide + advance_reg[2];
  /* verilator lint_on UNUSEDSIGNAL */

  localparam integer COUNT_1_VALUE = COUNT_LOW + 1;
  localparam integer COUNT_2_VALUE = COUNT_LOW + 2;
  localparam [COUNT_W-1:0] COUNT_0 = COUNT_LOW[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_1 = COUNT_1_VALUE[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_2 = COUNT_2_VALUE[COUNT_W-1:0];

  always @* begin
    phase_next = phase_reg;
    count_next = count_reg;
    if (s_valid) begin
      if (!next_low[CANDIDATE_W-1]) begin
        phase_next = next_low[PHASE_W-1:0];
        count_next = COUNT_0;
      end else if (!next_mid[CANDIDATE_W-1]) begin
        phase_next = next_mid[PHASE_W-1:0];
        count_next = COUNT_1;
      end else begin
        phase_next = next_high[PHASE_W-1:0];
        count_next = COUNT_2;
      end
    end
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      phase_reg <= {PHASE_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      phase_reg <= phase_next;
      count_reg <= count_next;
    end
  end

  // ==========================================================================
  // Positions, base selects and fractional delays
  // ==========================================================================
  reg [COUNT_W-1:0] count_2_reg;

  always @(posedge clk) begin
    count_2_reg <= count_reg;
  end

  assign out_count = count_2_reg;

  generate
    for (k = 0; k < OUT_MAX; k = k + 1) begin : g_position
      localparam integer BASE_FIRST_VALUE = (k * STEP_MIN) >> FRAC_W;
      localparam [BASE_W-1:0] BASE_FIRST = BASE_FIRST_VALUE[BASE_W-1:0];

      wire [POSITION_W-1:0] position_next = {{(POSITION_W - PHASE_W) {1'b0}}, phase_reg} +
          offset_reg[k];
      // Bits below the 12-bit delay and above the 2-bit select are not needed.
      /* verilator lint_off UNUSEDSIGNAL */
      reg [POSITION_W-1:0] position_reg;

      always @(posedge clk) begin
        position_reg <= position_next;
      end

      wire [BASE_W-1:0] base = position_reg[POSITION_W-1:FRAC_W];
      wire [BASE_W-1:0] base_offset = base - BASE_FIRST;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [SELECT_W-1:0] select_reg;
      reg [MU_W-1:0] mu_reg;

      always @(posedge clk) begin
        select_reg <= base_offset[SELECT_W-1:0];
        mu_reg     <= position_reg[FRAC_W-1:FRAC_W-MU_W];
      end

      assign out_select[k*SELECT_W+:SELECT_W] = select_reg;
      assign out_mu[k*MU_W+:MU_W] = mu_reg;
    end
  endgenerate

endmodule
