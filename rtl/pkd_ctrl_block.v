// ============================================================================
// pkd_ctrl_block.v : register words of one unit
// ============================================================================
`include "pkd_defines.vh"

module pkd_ctrl_block #(
    parameter                             WORDS     = 1,
    parameter [      `PKD_APB_ADDR_W-3:0] BASE      = 0,
    parameter [                WORDS-1:0] READ_ONLY = {WORDS{1'b0}},
    parameter [WORDS*`PKD_APB_DATA_W-1:0] MASKS     = {(WORDS * `PKD_APB_DATA_W) {1'b1}},
    parameter [WORDS*`PKD_APB_DATA_W-1:0] RESETS    = {(WORDS * `PKD_APB_DATA_W) {1'b0}}
) (
    input wire clk,
    input wire presetn,

    // Register access
    input  wire [`PKD_APB_ADDR_W-3:0] word,
    input  wire                       write,
    input  wire [`PKD_APB_DATA_W-1:0] pwdata,
    output reg                        hit,
    output reg                        read_only,
    output reg  [`PKD_APB_DATA_W-1:0] read_value,

    // Words, word i at bits 32·i up
    input  wire [WORDS*`PKD_APB_DATA_W-1:0] status,
    output wire [WORDS*`PKD_APB_DATA_W-1:0] value,
    output wire [                WORDS-1:0] written
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam ADDR_W = `PKD_APB_ADDR_W - 2;
  localparam DATA_W = `PKD_APB_DATA_W;

  // ==========================================================================
  // Words
  // ==========================================================================
  // A read-only word shows its status input, and the status inputs of
  // writable words are left open by the unit.
  genvar index;

  generate
    for (index = 0; index < WORDS; index = index + 1) begin : g_word
      if (READ_ONLY[index]) begin : g_status
        assign value[index*DATA_W+:DATA_W] = status[index*DATA_W+:DATA_W];
        assign written[index]              = 1'b0;
      end else begin : g_register
        wire              selected = (word == BASE + index);
        reg  [DATA_W-1:0] word_reg;

        always @(posedge clk) begin
          if (!presetn) begin
            word_reg <= RESETS[index*DATA_W+:DATA_W];
          end else if (write && selected) begin
            word_reg <= pwdata & MASKS[index*DATA_W+:DATA_W];
          end
        end

        assign value[index*DATA_W+:DATA_W] = word_reg;
        assign written[index]              = write && selected;

        wire unused_status = ^status[index*DATA_W+:DATA_W];
      end
    end
  endgenerate

  // ==========================================================================
  // Read decode
  // ==========================================================================
  integer position;

  always @* begin
    hit        = 1'b0;
    read_only  = 1'b0;
    read_value = {DATA_W{1'b0}};
    for (position = 0; position < WORDS; position = position + 1) begin
      if (word == BASE + position[ADDR_W-1:0]) begin
        hit        = 1'b1;
        read_only  = READ_ONLY[position];
        read_value = value[position*DATA_W+:DATA_W];
      end
    end
  end

endmodule
