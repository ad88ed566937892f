// ============================================================================
// pkd_sincos.v : quarter-wave sine and cosine
// ============================================================================
`include "pkd_defines.vh"

module pkd_sincos #(
    parameter OUT_W = 16
) (
    input  wire                           clk,
    input  wire        [`PKD_PHASE_W-1:0] phase,
    output wire signed [       OUT_W-1:0] cos_out,
    output wire signed [       OUT_W-1:0] sin_out
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam INDEX_W = 10;
  localparam TABLE_W = 19;
  localparam MAG_W = OUT_W - 1;
  localparam DROP = TABLE_W - OUT_W;
  localparam QUAD_W = 2;
  localparam INDEX_LSB = `PKD_PHASE_W - QUAD_W - INDEX_W;

  localparam [TABLE_W-1:0] ROUND_HALF = {{(TABLE_W - DROP) {1'b0}}, 1'b1, {(DROP - 1) {1'b0}}};
  localparam [MAG_W-1:0] MAG_MAX = {MAG_W{1'b1}};

  localparam [QUAD_W-1:0] QUAD_0 = 2'd0;
  localparam [QUAD_W-1:0] QUAD_1 = 2'd1;
  localparam [QUAD_W-1:0] QUAD_2 = 2'd2;

  // ==========================================================================
  // Stage 1: table lookup
  // ==========================================================================
  wire [QUAD_W-1:0] quadrant = phase[`PKD_PHASE_W-1-:QUAD_W];
  wire [INDEX_W-1:0] index = phase[INDEX_LSB+:INDEX_W];
  wire [INDEX_W-1:0] index_mirror = ~index;

  // The four phase bits below the table index are dropped, and each table
  // entry sits at the centre of its bin.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [INDEX_LSB-1:0] phase_below_index = phase[INDEX_LSB-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  wire [TABLE_W-1:0] sin_entry;
  wire [TABLE_W-1:0] cos_entry;

  pkd_sincos_rom u_sin_rom (
      .index(index),
      .value(sin_entry)
  );

  pkd_sincos_rom u_cos_rom (
      .index(index_mirror),
      .value(cos_entry)
  );

  // The rounding and clamp act on table constants only, so synthesis folds
  // them into the table and this stage stays a plain lookup.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TABLE_W-1:0] sin_rounded = sin_entry + ROUND_HALF;
  wire [TABLE_W-1:0] cos_rounded = cos_entry + ROUND_HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [  MAG_W-1:0] sin_mag = sin_rounded[TABLE_W-1] ? MAG_MAX : sin_rounded[DROP+:MAG_W];
  wire [  MAG_W-1:0] cos_mag = cos_rounded[TABLE_W-1] ? MAG_MAX : cos_rounded[DROP+:MAG_W];

  reg  [ QUAD_W-1:0] quadrant_reg;
  reg  [  MAG_W-1:0] sin_mag_reg;
  reg  [  MAG_W-1:0] cos_mag_reg;

  always @(posedge clk) begin
    quadrant_reg <= quadrant;
    sin_mag_reg  <= sin_mag;
    cos_mag_reg  <= cos_mag;
  end

  // ==========================================================================
  // Stage 2: quadrant fold
  // ==========================================================================
  wire signed [OUT_W-1:0] sin_pos = {1'b0, sin_mag_reg};
  wire signed [OUT_W-1:0] cos_pos = {1'b0, cos_mag_reg};

  reg signed  [OUT_W-1:0] cos_next;
  reg signed  [OUT_W-1:0] sin_next;

  always @* begin
    case (quadrant_reg)
      QUAD_0: begin
        cos_next = cos_pos;
        sin_next = sin_pos;
      end
      QUAD_1: begin
        cos_next = -sin_pos;
        sin_next = cos_pos;
      end
      QUAD_2: begin
        cos_next = -cos_pos;
        sin_next = -sin_pos;
      end
      default: begin
        cos_next = sin_pos;
        sin_next = -cos_pos;
      end
    endcase
  end

  reg signed [OUT_W-1:0] cos_reg;
  reg signed [OUT_W-1:0] sin_reg;

  always @(posedge clk) begin
    cos_reg <= cos_next;
    sin_reg <= sin_next;
  end

  assign cos_out = cos_reg;
  assign sin_out = sin_reg;

endmodule
