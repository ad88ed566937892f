// ============================================================================
// pkd_recip.v : table reciprocal in mantissa and shift form
// ============================================================================
`include "pkd_defines.vh"

module pkd_recip #(
    parameter IN_W  = 16,
    parameter OUT_W = 19
) (
    input  wire             clk,
    input  wire [ IN_W-1:0] in_value,
    output wire [OUT_W-1:0] out_recip
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam SHIFT_W = (IN_W > 16) ? 5 : (IN_W > 8) ? 4 : (IN_W > 4) ? 3 : 2;
  localparam MANT_W = OUT_W - SHIFT_W;
  localparam INDEX_W = 9;
  localparam ENTRIES = 1 << INDEX_W;
  localparam NORM_W = IN_W + INDEX_W;
  localparam integer TOP_BIT_INT = IN_W - 1;
  localparam [SHIFT_W-1:0] TOP_BIT = TOP_BIT_INT[SHIFT_W-1:0];

  // ==========================================================================
  // Table
  // ==========================================================================
  // Entry k is 1/(1 + (k + 0.5)/2^INDEX_W) in U0.MANT_W, rounded half up.
  // The arguments are constants, so the divide is done at elaboration.
  function [MANT_W-1:0] recip_entry;
    input integer k;
    reg [63:0] numer;
    reg [63:0] denom;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [63:0] quot;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      denom = {32'd0, 2 * ENTRIES + 2 * k + 1};
      numer = (64'd1 << (MANT_W + INDEX_W + 2)) + denom;
      quot = numer / (denom << 1);
      recip_entry = quot[MANT_W-1:0];
    end
  endfunction

  wire [MANT_W*ENTRIES-1:0] table_flat;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_table
      assign table_flat[entry*MANT_W+:MANT_W] = recip_entry(entry);
    end
  endgenerate

  // ==========================================================================
  // Stage 1: normalize
  // ==========================================================================
  reg [SHIFT_W-1:0] lead_next;
  integer bit_index;

  always @* begin
    lead_next = {SHIFT_W{1'b0}};
    for (bit_index = 1; bit_index < IN_W; bit_index = bit_index + 1) begin
      if (in_value[bit_index]) begin
        lead_next = bit_index[SHIFT_W-1:0];
      end
    end
  end

  // The leading one lands on the top bit, and the table index is the next
  // INDEX_W bits. Bits further down are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SHIFT_W-1:0] left_shift = TOP_BIT - lead_next;
  wire [ NORM_W-1:0] normalized = {in_value, {INDEX_W{1'b0}}} << left_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [SHIFT_W-1:0] lead_reg;
  reg  [INDEX_W-1:0] index_reg;

  always @(posedge clk) begin
    lead_reg  <= lead_next;
    index_reg <= normalized[NORM_W-2-:INDEX_W];
  end

  // ==========================================================================
  // Stage 2: lookup
  // ==========================================================================
  reg [ MANT_W-1:0] mant_reg;
  reg [SHIFT_W-1:0] shift_reg;

  always @(posedge clk) begin
    mant_reg  <= table_flat[index_reg*MANT_W+:MANT_W];
    shift_reg <= lead_reg;
  end

  assign out_recip = {shift_reg, mant_reg};

endmodule
