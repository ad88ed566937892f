// ============================================================================
// pkd_eq_block_count.v : term count of an adaptation block
// ============================================================================
`include "pkd_defines.vh"

module pkd_eq_block_count #(
    parameter COUNT_W = 10
) (
    input  wire                      clk,
    input  wire                      aresetn,
    input  wire                      clear,
    input  wire                      term_valid,
    input  wire [`PKD_EQ_MODE_W-1:0] term_mode,
    input  wire [`PKD_EQ_MODE_W-1:0] mode,
    input  wire [       COUNT_W-1:0] last_count,
    output wire                      add,
    output wire                      block_done,
    output wire                      final_valid
);

  reg [COUNT_W-1:0] count_reg;
  reg               final_valid_reg;

  // A term counts only in its own mode, and the term that reaches or passes
  // the last count completes the block.
  assign add        = term_valid && (term_mode == mode);
  assign block_done = add && (count_reg >= last_count);

  always @(posedge clk) begin
    if (!aresetn || clear) begin
      count_reg       <= {COUNT_W{1'b0}};
      final_valid_reg <= 1'b0;
    end else begin
      final_valid_reg <= block_done;
      if (block_done) begin
        count_reg <= {COUNT_W{1'b0}};
      end else if (add) begin
        count_reg <= count_reg + 1'b1;
      end
    end
  end

  assign final_valid = final_valid_reg;

endmodule
