// ============================================================================
// pkd_eq_reg_delay.v : row regressor delay past the EM pipeline
// ============================================================================
`include "pkd_defines.vh"

module pkd_eq_reg_delay #(
    parameter DELAY = 58
) (
    input  wire                     clk,
    input  wire                     aresetn,
    input  wire                     s_valid,
    input  wire                     s_reg_valid,
    input  wire [             15:0] s_reg_phase,
    input  wire [`PKD_EQ_REG_W-1:0] s_regressor,
    output wire                     m_reg_valid,
    output wire [             15:0] m_reg_phase,
    output wire [`PKD_EQ_REG_W-1:0] m_regressor
);

  localparam DATA_W = 16 + `PKD_EQ_REG_W;

  // The EM pipeline is a fixed delay for every row, so the regressor of a
  // row shifts beside it without a tag.
  reg [DELAY-1:0] valid_reg;
  reg [DATA_W-1:0] data_reg[0:DELAY-1];

  always @(posedge clk) begin
    if (!aresetn) begin
      valid_reg <= {DELAY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[DELAY-2:0], s_valid && s_reg_valid};
    end
  end

  integer stage;

  always @(posedge clk) begin
    data_reg[0] <= {s_reg_phase, s_regressor};
    for (stage = 1; stage < DELAY; stage = stage + 1) begin
      data_reg[stage] <= data_reg[stage-1];
    end
  end

  assign m_reg_valid = valid_reg[DELAY-1];
  assign m_reg_phase = data_reg[DELAY-1][DATA_W-1-:16];
  assign m_regressor = data_reg[DELAY-1][`PKD_EQ_REG_W-1:0];

endmodule
