// ============================================================================
// pkd_chk_run_cycles.sv : checker count of cycles since aresetn
// ============================================================================
module pkd_chk_run_cycles (
    input  logic       clk,
    input  logic       aresetn,
    output logic [7:0] count
);

  // Saturates, so that long look-backs stay enabled
  always_ff @(posedge clk) begin
    if (!aresetn) begin
      count <= '0;
    end else if (count != '1) begin
      count <= count + 8'd1;
    end
  end

endmodule
