// ============================================================================
// pkd_timing_rec.v : timing NCO, Farrow interpolator and gearbox
// ============================================================================
`include "pkd_defines.vh"

module pkd_timing_rec #(
    parameter LANES = 16
) (
    input  wire                      clk,
    input  wire                      aresetn,
    input  wire                      s_valid,
    input  wire [      80*LANES-1:0] s_data,
    input  wire [              23:0] tim_step,
    input  wire                      tim_enable,
    input  wire [               4:0] tim_kp_shift,
    input  wire [               4:0] tim_ki_shift,
    input  wire [               2:0] seq_state,
    input  wire                      seq_restart,
    output wire                      tim_lock,
    output wire [              15:0] tim_integral,
    output wire                      m_valid,
    output wire [`PKD_MAX_LANES-1:0] m_lane_valid,
    output wire [   `PKD_LANE_W-1:0] m_head_lane,
    output wire [      80*LANES-1:0] m_data
);

  // ==========================================================================
  // Sizes and pipeline depths
  // ==========================================================================
  localparam SAMPLES = 2 * LANES;
  localparam OUT_MID = (15 * SAMPLES) / 16;
  localparam OUT_MAX = OUT_MID + 1;
  localparam COUNT_W = $clog2(OUT_MAX + 1);
  localparam OUT_W = `PKD_POLS * OUT_MAX * `PKD_SMP_CPX_W;

  // Legal step range, U2.22. The lower bound fixes the first of the three
  // base candidates of every output.
  localparam [23:0] STEP_MIN = 24'h43C000;
  localparam [23:0] STEP_MAX = 24'h44C000;

  localparam [2:0] SEQ_MANUAL = 3'd7;

  localparam COUNT_STAGE = 2;
  localparam FARROW_STAGE = 8;

  // ==========================================================================
  // Valid and count pipeline
  // ==========================================================================
  reg [FARROW_STAGE:1] valid_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      valid_reg <= {FARROW_STAGE{1'b0}};
    end else begin
      valid_reg <= {valid_reg[FARROW_STAGE-1:1], s_valid};
    end
  end

  wire [COUNT_W-1:0] nco_count;
  reg [COUNT_W-1:0] count_reg[COUNT_STAGE+1:FARROW_STAGE];

  integer stage;

  always @(posedge clk) begin
    count_reg[COUNT_STAGE+1] <= nco_count;
    for (stage = COUNT_STAGE + 2; stage <= FARROW_STAGE; stage = stage + 1) begin
      count_reg[stage] <= count_reg[stage-1];
    end
  end

  // ==========================================================================
  // Timing NCO
  // ==========================================================================
  wire [ 2*OUT_MAX-1:0] nco_select;
  wire [12*OUT_MAX-1:0] nco_mu;
  wire [          23:0] loop_step;

  wire                  loop_run = (seq_state == SEQ_MANUAL) ? tim_enable : 1'b1;
  wire [          23:0] nco_step = loop_run ? loop_step : tim_step;

  pkd_timing_nco #(
      .SAMPLES (SAMPLES),
      .OUT_MAX (OUT_MAX),
      .COUNT_W (COUNT_W),
      .STEP_MIN(STEP_MIN)
  ) u_nco (
      .clk       (clk),
      .aresetn   (aresetn),
      .s_valid   (s_valid),
      .tim_step  (nco_step),
      .out_count (nco_count),
      .out_select(nco_select),
      .out_mu    (nco_mu)
  );

  // ==========================================================================
  // Farrow interpolator
  // ==========================================================================
  wire [OUT_W-1:0] farrow_data;

  pkd_farrow #(
      .SAMPLES (SAMPLES),
      .OUT_MAX (OUT_MAX),
      .STEP_MIN(STEP_MIN)
  ) u_farrow (
      .clk      (clk),
      .aresetn  (aresetn),
      .s_valid  (s_valid),
      .s_data   (s_data),
      .in_select(nco_select),
      .in_mu    (nco_mu),
      .out_data (farrow_data)
  );

  // ==========================================================================
  // Gearbox
  // ==========================================================================
  wire                      gear_valid;
  wire [`PKD_MAX_LANES-1:0] gear_lane_valid;
  wire [   `PKD_LANE_W-1:0] gear_head_lane;
  wire [      80*LANES-1:0] gear_data;

  pkd_gearbox #(
      .LANES  (LANES),
      .OUT_MAX(OUT_MAX),
      .COUNT_W(COUNT_W)
  ) u_gearbox (
      .clk         (clk),
      .aresetn     (aresetn),
      .in_valid    (valid_reg[FARROW_STAGE]),
      .in_count    (count_reg[FARROW_STAGE]),
      .in_data     (farrow_data),
      .m_valid     (gear_valid),
      .m_lane_valid(gear_lane_valid),
      .m_head_lane (gear_head_lane),
      .m_data      (gear_data)
  );

  assign m_valid      = gear_valid;
  assign m_lane_valid = gear_lane_valid;
  assign m_head_lane  = gear_head_lane;
  assign m_data       = gear_data;

  // ==========================================================================
  // Gardner detector and loop filter
  // ==========================================================================
  wire               error_valid;
  wire signed [26:0] error_sum;
  wire signed [25:0] quad_sum;
  wire signed [25:0] power_sum;

  pkd_gardner #(
      .LANES(LANES)
  ) u_gardner (
      .clk          (clk),
      .aresetn      (aresetn),
      .in_valid     (gear_valid),
      .in_lane_valid(gear_lane_valid),
      .in_head_lane (gear_head_lane),
      .in_data      (gear_data),
      .out_valid    (error_valid),
      .out_error    (error_sum),
      .out_quad     (quad_sum),
      .out_power    (power_sum)
  );

  pkd_gardner_loop #(
      .LANES   (LANES),
      .STEP_MIN(STEP_MIN),
      .STEP_MAX(STEP_MAX)
  ) u_loop (
      .clk     (clk),
      .aresetn (aresetn),
      .in_valid(error_valid),
      .in_error(error_sum),
      .in_quad (quad_sum),
      .in_power(power_sum),
      .run     (loop_run),
      .restart (seq_restart),
      .kp_shift(tim_kp_shift),
      .ki_shift(tim_ki_shift),
      .tim_step(tim_step),
      .step    (loop_step),
      .lock    (tim_lock),
      .integral(tim_integral)
  );

endmodule
