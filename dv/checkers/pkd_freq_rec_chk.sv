// ============================================================================
// pkd_freq_rec_chk.sv : frequency recovery latency and pilot assertions
// ============================================================================
`include "pkd_defines.vh"

module pkd_freq_rec_chk (
    input wire                   clk,
    input wire                   aresetn,
    input wire                   s_valid,
    input wire [ `PKD_TAG_W-1:0] s_tag,
    input wire                   m_valid,
    input wire [ `PKD_TAG_W-1:0] m_tag,
    input wire                   pilot_valid,
    input wire [`PKD_BSEQ_W-1:0] pilot_block_seq,
    input wire                   pilot_sf,
    input wire                   pilot_epoch,
    input wire [ `PKD_GEN_W-1:0] pilot_gen
);

  // ==========================================================================
  // Local state
  // ==========================================================================
  localparam BEAT_LATENCY = 7;
  localparam PILOT_LATENCY = 20;

  reg [4:0] settled_reg;
  always @(posedge clk) begin
    if (!aresetn) begin
      settled_reg <= 5'd0;
    end else if (settled_reg != 5'd31) begin
      settled_reg <= settled_reg + 5'd1;
    end
  end

  wire settled_beat = (settled_reg > BEAT_LATENCY);
  wire settled_pilot = (settled_reg > PILOT_LATENCY);

  wire pilot_beat = s_valid & s_tag[`PKD_TAG_SYNC] & s_tag[`PKD_TAG_GRID];
  wire [`PKD_BSEQ_W-1:0] grid_block = (s_tag[`PKD_TAG_BLOCK_OFS] == 8'd0) ?
      s_tag[`PKD_TAG_BLOCK_SEQ] : s_tag[`PKD_TAG_BLOCK_SEQ] + 1'b1;

  // ==========================================================================
  // Beat path
  // ==========================================================================
  a_beat_latency :
  assert property (@(posedge clk) disable iff (!aresetn) settled_beat |-> (m_valid == $past(
      s_valid, BEAT_LATENCY
  )));

  a_tag_unchanged :
  assert property (@(posedge clk) disable iff (!aresetn)
      (settled_beat && m_valid) |-> (m_tag == $past(
      s_tag, BEAT_LATENCY
  )));

  // ==========================================================================
  // Pilot path
  // ==========================================================================
  // The pilot checks look 20 cycles back at a handful of bits, which costs
  // little in simulation.
  /* verilator lint_off TICKCOUNT */
  a_pilot_latency :
  assert property (@(posedge clk) disable iff (!aresetn) settled_pilot |-> (pilot_valid == $past(
      pilot_beat, PILOT_LATENCY
  )));

  a_pilot_fields :
  assert property (@(posedge clk) disable iff (!aresetn)
      (settled_pilot && pilot_valid) |->
      ((pilot_block_seq == $past(
      grid_block, PILOT_LATENCY
  )) && (pilot_sf == $past(
      s_tag[`PKD_TAG_SF_START], PILOT_LATENCY
  )) && (pilot_epoch == $past(
      s_tag[`PKD_TAG_EPOCH], PILOT_LATENCY
  )) && (pilot_gen == $past(
      s_tag[`PKD_TAG_GEN], PILOT_LATENCY
  ))));
  /* verilator lint_on TICKCOUNT */

endmodule

bind pkd_freq_rec pkd_freq_rec_chk u_freq_rec_chk (
    .clk            (clk),
    .aresetn        (aresetn),
    .s_valid        (s_valid),
    .s_tag          (s_tag),
    .m_valid        (m_valid),
    .m_tag          (m_tag),
    .pilot_valid    (pilot_valid),
    .pilot_block_seq(pilot_block_seq),
    .pilot_sf       (pilot_sf),
    .pilot_epoch    (pilot_epoch),
    .pilot_gen      (pilot_gen)
);
