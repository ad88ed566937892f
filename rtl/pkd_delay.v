// ============================================================================
// pkd_delay.v : fixed delay line for side-band fields
// ============================================================================
module pkd_delay #(
    parameter WIDTH = 1,
    parameter DEPTH = 1,
    parameter RESET = 0
) (
    input  wire             clk,
    input  wire             aresetn,
    input  wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data
);

  // ==========================================================================
  // Stages
  // ==========================================================================
  // Stage 0 is the newest. Only a line that carries control state takes the
  // reset, so a data line is left without one.
  generate
    if (DEPTH == 0) begin : g_wire
      assign out_data = in_data;

      wire unused_reset = clk ^ aresetn;
    end else begin : g_line
      reg  [WIDTH*DEPTH-1:0] line_reg;
      wire [WIDTH*DEPTH-1:0] line_next;

      if (DEPTH == 1) begin : g_single
        assign line_next = in_data;
      end else begin : g_shift
        assign line_next = {line_reg[WIDTH*(DEPTH-1)-1:0], in_data};
      end

      if (RESET != 0) begin : g_reset
        always @(posedge clk) begin
          if (!aresetn) begin
            line_reg <= {(WIDTH * DEPTH) {1'b0}};
          end else begin
            line_reg <= line_next;
          end
        end
      end else begin : g_free
        always @(posedge clk) begin
          line_reg <= line_next;
        end

        wire unused_reset = aresetn;
      end

      assign out_data = line_reg[WIDTH*(DEPTH-1)+:WIDTH];
    end
  endgenerate

endmodule
