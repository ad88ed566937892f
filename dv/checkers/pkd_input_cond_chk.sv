// ============================================================================
// pkd_input_cond_chk.sv : input conditioning assertions
// ============================================================================
`include "pkd_defines.vh"

module pkd_input_cond_chk #(
    parameter LANES       = 16,
    parameter QUEUE_DEPTH = 9,
    parameter INDEX_W     = 4
) (
    input logic                clk,
    input logic                aresetn,
    input logic                s_valid,
    input logic [         2:0] cond_enable,
    input logic                m_valid,
    input logic [80*LANES-1:0] m_data,
    input logic                stat_push,
    input logic                update,
    input logic [ INDEX_W-1:0] queue_count,
    input logic [        23:0] dc_i_x,
    input logic [        23:0] dc_q_y,
    input logic [        23:0] coef_x,
    input logic [        23:0] coef_y,
    input logic [        26:0] gain_i_x,
    input logic [        26:0] gain_q_y,
    input logic [         7:0] settle_count,
    input logic [         2:0] gear,
    input logic                average_x_zero,
    input logic                average_y_zero
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int LATENCY = 5;
  localparam int VALUES = 4 * LANES * 2;
  localparam logic [9:0] MOST_NEGATIVE = 10'h200;
  localparam logic [26:0] GAIN_ONE = 27'h0800000;
  localparam logic [7:0] SETTLED_UPDATES = 8'd128;
  localparam logic [2:0] GEAR_TOP = 3'd5;

  // ==========================================================================
  // Cycles since aresetn
  // ==========================================================================
  // A look back of n cycles is taken only once n edges have passed since the
  // reset, because a one-cycle reset leaves the values from before it there.
  logic [7:0] run_cycles;

  pkd_chk_run_cycles u_run_cycles (
      .clk    (clk),
      .aresetn(aresetn),
      .count  (run_cycles)
  );

  // ==========================================================================
  // Output range
  // ==========================================================================
  logic out_of_range;

  always_comb begin
    out_of_range = 1'b0;
    for (int value = 0; value < VALUES; value++) begin
      if (m_data[value*10+:10] == MOST_NEGATIVE) out_of_range = 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_latency_in :
  assert property (@(posedge clk) disable iff (!aresetn) s_valid |-> ##LATENCY m_valid);

  a_latency_out :
  assert property (@(posedge clk) disable iff (!aresetn)
      run_cycles >= 8'(LATENCY) && m_valid |-> $past(s_valid, LATENCY));

  a_output_range :
  assert property (@(posedge clk) disable iff (!aresetn) m_valid |-> !out_of_range);

  // Statistics queue
  a_pop_has_entry :
  assert property (@(posedge clk) disable iff (!aresetn) update |-> queue_count != '0);

  a_push_has_room :
  assert property (@(posedge clk) disable iff (!aresetn)
      stat_push && !update |-> queue_count < INDEX_W'(QUEUE_DEPTH));

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!aresetn) queue_count <= INDEX_W'(QUEUE_DEPTH));

  a_update_on_beat :
  assert property (@(posedge clk) disable iff (!aresetn) update |-> s_valid);

  // Disabled loops hold their neutral values
  a_dc_neutral :
  assert property (@(posedge clk) disable iff (!aresetn)
      !cond_enable[0] |=> dc_i_x == '0 && dc_q_y == '0);

  a_iq_neutral :
  assert property (@(posedge clk) disable iff (!aresetn)
      !cond_enable[1] |=> coef_x == '0 && coef_y == '0);

  a_agc_neutral :
  assert property (@(posedge clk) disable iff (!aresetn)
      !cond_enable[2] |=> gain_i_x == GAIN_ONE && gain_q_y == GAIN_ONE);

  a_average_neutral :
  assert property (@(posedge clk) disable iff (!aresetn)
      !cond_enable[2] |=> average_x_zero && average_y_zero);

  // Settling and gears
  a_settle_bound :
  assert property (@(posedge clk) disable iff (!aresetn) settle_count <= SETTLED_UPDATES);

  a_gear_bound :
  assert property (@(posedge clk) disable iff (!aresetn) gear <= GEAR_TOP);

  a_gear_after_settled :
  assert property (@(posedge clk) disable iff (!aresetn) gear != '0 |-> settle_count == SETTLED_UPDATES);

  a_gear_steps :
  assert property (@(posedge clk) disable iff (!aresetn)
      $past(aresetn) && gear != $past(gear) |-> gear == '0 || gear == $past(gear) + 3'd1);

  a_phase_on_update :
  assert property (@(posedge clk) disable iff (!aresetn)
      $past(aresetn) && ((gear != $past(gear)) || (settle_count != $past(settle_count))) |-> $past(update));

endmodule

bind pkd_input_cond pkd_input_cond_chk #(
    .LANES      (LANES),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .INDEX_W    (INDEX_W)
) u_input_cond_chk (
    .clk        (clk),
    .aresetn    (aresetn),
    .s_valid    (s_valid),
    .cond_enable(cond_enable),
    .m_valid    (m_valid),
    .m_data     (m_data),
    .stat_push  (stat_push),
    .update     (update),
    .queue_count(queue_count_reg),
    .dc_i_x     (g_pol[0].u_pol.dc_i_reg),
    .dc_q_y     (g_pol[1].u_pol.dc_q_reg),
    .coef_x     (g_pol[0].u_pol.coef_reg),
    .coef_y     (g_pol[1].u_pol.coef_reg),
    .gain_i_x   (g_pol[0].u_pol.gain_i_reg),
    .gain_q_y   (g_pol[1].u_pol.gain_q_reg),
    .settle_count  (settle_count_reg),
    .gear          (gear_reg),
    .average_x_zero(g_pol[0].u_pol.average_i_reg == '0 && g_pol[0].u_pol.average_q_reg == '0),
    .average_y_zero(g_pol[1].u_pol.average_i_reg == '0 && g_pol[1].u_pol.average_q_reg == '0)
);
