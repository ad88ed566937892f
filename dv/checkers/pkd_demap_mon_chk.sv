// ============================================================================
// pkd_demap_mon_chk.sv : signal monitor window gating assertions
// ============================================================================
`include "pkd_defines.vh"

module pkd_demap_mon_chk (
    input logic       clk,
    input logic       aresetn,
    input logic       out_enable,
    input logic       row_add,
    input logic       row_in_flight,
    input logic       window_empty,
    input logic [1:0] pilot_slip
);

  // ==========================================================================
  // Enable history
  // ==========================================================================
  // Cycles in a row before this one with out_enable high, saturating at 7
  logic [2:0] enable_run_reg;

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      enable_run_reg <= '0;
    end else if (!out_enable) begin
      enable_run_reg <= '0;
    end else if (enable_run_reg != 3'd7) begin
      enable_run_reg <= enable_run_reg + 3'd1;
    end
  end

  // out_enable of the last five cycles, the oldest in bit 4
  logic [4:0] enable_past_reg;

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      enable_past_reg <= '0;
    end else begin
      enable_past_reg <= {enable_past_reg[3:0], out_enable};
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_row_needs_enable :
  assert property (@(posedge clk) disable iff (!aresetn)
      row_add |-> out_enable && enable_run_reg >= 3'd5);

  a_disabled_window_empty :
  assert property (@(posedge clk) disable iff (!aresetn) !out_enable |=> window_empty);

  // A slip pulse belongs to the row that arrived five cycles before.
  a_slip_needs_enable :
  assert property (@(posedge clk) disable iff (!aresetn) pilot_slip != '0 |-> enable_past_reg[4]);

  c_window_dropped_by_enable :
  cover property (@(posedge clk) disable iff (!aresetn) out_enable ##1 !out_enable && !window_empty);

  c_row_dropped_in_flight :
  cover property (@(posedge clk) disable iff (!aresetn) row_in_flight && !out_enable);

endmodule

bind pkd_demap_mon pkd_demap_mon_chk u_demap_mon_chk (
    .clk          (clk),
    .aresetn      (aresetn),
    .out_enable   (out_enable),
    .row_add      (row_add),
    .row_in_flight(r1_valid_reg || r2_valid_reg || r3_valid_reg || r4_valid_reg || r5_valid_reg),
    .window_empty (pilot_count_reg == '0 && data_count_reg == '0 &&
                   pilot_acc_x_reg == '0 && pilot_acc_y_reg == '0 &&
                   square_acc_x_reg == '0 && square_acc_y_reg == '0 &&
                   along_acc_x_reg == '0 && along_acc_y_reg == '0 &&
                   data_acc_x_reg == '0 && data_acc_y_reg == '0),
    .pilot_slip   (pilot_slip)
);
