// ============================================================================
// pkd_seq_div.v : restoring sequential unsigned divider
// ============================================================================
`include "pkd_defines.vh"

module pkd_seq_div #(
    parameter NUM_W = 32,
    parameter DEN_W = 16
) (
    input  wire             clk,
    input  wire             aresetn,
    input  wire             start,
    input  wire [NUM_W-1:0] numer,
    input  wire [DEN_W-1:0] denom,
    output wire             busy,
    output wire             done,
    output wire [NUM_W-1:0] quot
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam REM_W = DEN_W + 1;
  localparam COUNT_W = $clog2(NUM_W + 2);
  localparam [COUNT_W-1:0] LAST_STEP = NUM_W;

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg                busy_reg;
  reg                busy_next;
  reg                done_reg;
  reg                done_next;
  reg  [COUNT_W-1:0] step_reg;
  reg  [COUNT_W-1:0] step_next;
  reg  [  REM_W-1:0] rem_reg;
  reg  [  REM_W-1:0] rem_next;
  reg  [  NUM_W-1:0] shift_reg;
  reg  [  NUM_W-1:0] shift_next;
  reg  [  DEN_W-1:0] denom_reg;
  reg  [  DEN_W-1:0] denom_next;
  reg  [  NUM_W-1:0] quot_reg;
  reg  [  NUM_W-1:0] quot_next;

  // ==========================================================================
  // One quotient bit per step
  // ==========================================================================
  wire [  REM_W-1:0] rem_shifted = {rem_reg[REM_W-2:0], shift_reg[NUM_W-1]};
  wire [    REM_W:0] rem_trial = {1'b0, rem_shifted} - {2'b00, denom_reg};
  wire               bit_set = ~rem_trial[REM_W];

  always @* begin
    busy_next  = busy_reg;
    done_next  = 1'b0;
    step_next  = step_reg;
    rem_next   = rem_reg;
    shift_next = shift_reg;
    denom_next = denom_reg;
    quot_next  = quot_reg;

    if (!busy_reg) begin
      if (start) begin
        busy_next  = 1'b1;
        step_next  = {COUNT_W{1'b0}};
        rem_next   = {REM_W{1'b0}};
        shift_next = numer;
        denom_next = denom;
      end
    end else if (step_reg == LAST_STEP) begin
      // quotient stays in quot_reg until the next division ends
      busy_next = 1'b0;
      done_next = 1'b1;
      quot_next = shift_reg;
    end else begin
      step_next  = step_reg + 1'b1;
      rem_next   = bit_set ? rem_trial[REM_W-1:0] : rem_shifted;
      shift_next = {shift_reg[NUM_W-2:0], bit_set};
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================
  always @(posedge clk) begin
    if (!aresetn) begin
      busy_reg <= 1'b0;
      done_reg <= 1'b0;
      step_reg <= {COUNT_W{1'b0}};
      quot_reg <= {NUM_W{1'b0}};
    end else begin
      busy_reg <= busy_next;
      done_reg <= done_next;
      step_reg <= step_next;
      quot_reg <= quot_next;
    end
  end

  always @(posedge clk) begin
    rem_reg   <= rem_next;
    shift_reg <= shift_next;
    denom_reg <= denom_next;
  end

  assign busy = busy_reg;
  assign done = done_reg;
  assign quot = quot_reg;

endmodule
