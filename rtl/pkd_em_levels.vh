// ============================================================================
// pkd_em_levels.vh : constellation level functions
// ============================================================================
// Included inside a module body, which must define LEVEL_W and INDEX_W.

// In the RTL these functions only build constant tables at elaboration, so
// their bodies are left out of line and branch coverage.
/* verilator coverage_off */

function [LEVEL_W-1:0] positive_level;
  input [1:0] fmt;
  input [2:0] rank;
  begin
    positive_level = {LEVEL_W{1'b0}};
    case (fmt)
      `PKD_FMT_QPSK:  positive_level = 11'd362;
      `PKD_FMT_QAM16: positive_level = rank[0] ? 11'd486 : 11'd162;
      `PKD_FMT_QAM64: begin
        case (rank[1:0])
          2'd0: positive_level = 11'd79;
          2'd1: positive_level = 11'd237;
          2'd2: positive_level = 11'd395;
          default: positive_level = 11'd553;
        endcase
      end
      default: begin
        case (rank)
          3'd0: positive_level = 11'd39;
          3'd1: positive_level = 11'd118;
          3'd2: positive_level = 11'd196;
          3'd3: positive_level = 11'd275;
          3'd4: positive_level = 11'd353;
          3'd5: positive_level = 11'd432;
          3'd6: positive_level = 11'd510;
          default: positive_level = 11'd589;
        endcase
      end
    endcase
  end
endfunction

// Level k counted from the most negative one.
function signed [LEVEL_W-1:0] level_value;
  input [1:0] fmt;
  input [INDEX_W-1:0] k;
  reg [INDEX_W-1:0] half;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [INDEX_W-1:0] rank;
  /* verilator lint_on UNUSEDSIGNAL */
  begin
    half = 4'd1 << fmt;
    if (k >= half) begin
      rank = k - half;
      level_value = positive_level(fmt, rank[2:0]);
    end else begin
      rank = half - 4'd1 - k;
      level_value = -positive_level(fmt, rank[2:0]);
    end
  end
endfunction

// Every level of one format, level k in bits k·LEVEL_W and up
function [(1<<INDEX_W)*LEVEL_W-1:0] level_row;
  input [1:0] fmt;
  integer k;
  begin
    for (k = 0; k < (1 << INDEX_W); k = k + 1) begin
      level_row[k*LEVEL_W+:LEVEL_W] = level_value(fmt, k[INDEX_W-1:0]);
    end
  end
endfunction

// Nominal spacing of adjacent levels, used in the pair ratios.
function [LEVEL_W-1:0] level_spacing;
  input [1:0] fmt;
  begin
    case (fmt)
      `PKD_FMT_QPSK:  level_spacing = 11'd724;
      `PKD_FMT_QAM16: level_spacing = 11'd324;
      `PKD_FMT_QAM64: level_spacing = 11'd158;
      default:        level_spacing = 11'd79;
    endcase
  end
endfunction

// Midpoint of levels j and j + 1 in eighths, zero past the last pair.
function signed [LEVEL_W+2:0] midpoint_eighths;
  input [1:0] fmt;
  input [INDEX_W-1:0] j;
  reg signed [LEVEL_W-1:0] low_level;
  reg signed [LEVEL_W-1:0] high_level;
  reg signed [LEVEL_W+2:0] low_value;
  reg signed [LEVEL_W+2:0] high_value;
  begin
    low_level  = level_value(fmt, j);
    high_level = level_value(fmt, j + 4'd1);
    low_value  = {{3{low_level[LEVEL_W-1]}}, low_level};
    high_value = {{3{high_level[LEVEL_W-1]}}, high_level};
    if ({1'b0, j} + 5'd2 > (5'd2 << fmt)) begin
      midpoint_eighths = {(LEVEL_W + 3) {1'b0}};
    end else begin
      midpoint_eighths = (low_value + high_value) <<< 2;
    end
  end
endfunction
/* verilator coverage_on */
