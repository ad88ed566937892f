// ============================================================================
// pkd_rx.v : coherent receiver DSP, top level
// ============================================================================
`include "pkd_defines.vh"

module pkd_rx #(
    parameter LANES = 16
) (
    input  wire                           clk,
    input  wire                           aresetn,
    input  wire                           presetn,

    input  wire [64*LANES-1:0]            s_axis_tdata,
    input  wire                           s_axis_tvalid,
    output wire                           s_axis_tready,

    output wire [80*LANES-1:0]            m_axis_tdata,
    output wire [`PKD_TUSER_W-1:0]        m_axis_tuser,
    output wire                           m_axis_tlast,
    output wire                           m_axis_tvalid,
    input  wire                           m_axis_tready,

    input  wire                           psel,
    input  wire                           penable,
    input  wire                           pwrite,
    input  wire [`PKD_APB_ADDR_W-1:0]     paddr,
    input  wire [`PKD_APB_DATA_W-1:0]     pwdata,
    input  wire [3:0]                     pstrb,
    input  wire [2:0]                     pprot,
    output wire [`PKD_APB_DATA_W-1:0]     prdata,
    output wire                           pready,
    output wire                           pslverr,

    output wire                           irq
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam COND_BEAT_W = 80 * LANES;
  localparam HALF_BEAT_W = 80 * LANES;
  localparam SYM_BEAT_W  = 48 * LANES;
  localparam PHASE_BEAT_W = 32 * LANES;
  localparam TAPS_W      = 4 * `PKD_MAX_TAPS * `PKD_TAP_CPX_W;
  localparam PHASE_W     = `PKD_PHASE_W;
  localparam EM_LATENCY  = 58;

  // ==========================================================================
  // Input stream
  // ==========================================================================
  // The stream never stalls, so tready only shows that the datapath is out of
  // reset. It rises one cycle after aresetn is released and falls in the first
  // cycle of a reset, so no beat is taken while the datapath is in reset.
  reg s_axis_tready_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      s_axis_tready_reg <= 1'b0;
    end else begin
      s_axis_tready_reg <= 1'b1;
    end
  end

  assign s_axis_tready = s_axis_tready_reg & aresetn;

  wire in_valid = s_axis_tvalid & s_axis_tready;

  // ==========================================================================
  // Control and settings
  // ==========================================================================
  wire [`PKD_CFG_W-1:0]  cfg_bank0;
  wire [`PKD_CFG_W-1:0]  cfg_bank1;
  wire                   active_epoch;
  wire                   commit_pending;
  wire                   commit_start;
  wire                   commit_bank;
  wire                   epoch_flip;
  wire                   out_epoch;
  wire                   gains_busy;

  wire [2:0]             cond_enable;
  wire [3:0]             cond_dc_shift;
  wire [3:0]             cond_iq_shift;
  wire [3:0]             cond_agc_shift;
  wire [9:0]             cond_agc_target;
  wire [23:0]            tim_step;
  wire                   sync_enable;
  wire [15:0]            sync_threshold;
  wire [4:0]             sync_confirm;
  wire [3:0]             sync_miss_limit;
  wire [15:0]            freq_step;
  wire [23:0]            n0_default;
  wire [3:0]             mon_avg_log2;
  wire                   n0_feedback;

  // Timing loop
  wire                   tim_enable;
  wire [4:0]             tim_kp_shift;
  wire [4:0]             tim_ki_shift;
  wire                   tim_lock;
  wire [15:0]            tim_integral;

  // Input conditioning status
  wire                   agc_settled;
  wire [2:0]             cond_gear;

  wire [7:0]             tap_addr;
  wire [31:0]            tap_wdata;
  wire                   tap_write;
  wire [31:0]            tap_rdata;
  wire                   row_shift;
  wire [3:0]             row_shift_symbols;
  wire                   row_reload;
  wire                   bank_reset;

  wire [`PKD_EQ_CTRL_W-1:0]  eq_ctrl;
  wire [`PKD_EQ_STEP_W-1:0]  eq_step;
  wire [`PKD_EQ_BLOCK_W-1:0] eq_block;
  wire [`PKD_EQ_SING_W-1:0]  eq_sing;
  wire [4:0]                 eq_dd_track;
  wire [5:0]                 eq_dd_ref_scale;
  wire [7:0]                 eq_dd_settle;
  wire [31:0]                eq_status;
  wire [`PKD_EQ_CONV_W-1:0]  eq_conv;
  wire [31:0]                eq_conv_status;
  wire                       eq_converged;

  wire [1:0]             sync_state;
  wire [1:0]             sync_hypothesis;
  wire [3:0]             sync_xy_offset;
  wire                   sync_lof;
  wire [`PKD_GEN_W-1:0]  lock_gen;
  wire                   sf_discard;
  wire [1:0]             store_loss;

  // Frequency acquisition
  wire                   freq_acquire;
  wire                   freq_loop;
  wire                   freq_alias;
  wire [3:0]             freq_kp;
  wire [3:0]             freq_ki;
  wire [3:0]             alias_length;
  wire [3:0]             alias_threshold;
  wire                   alias_step;
  wire                   alias_step_down;
  wire [23:0]            nco_step;
  wire                   freq_acq_pending;
  wire                   freq_loop_active;
  wire                   freq_acq_done;
  wire                   alias_run;
  wire                   alias_restart;
  wire                   alias_valid;
  wire                   alias_false;
  wire                   alias_down;
  wire [15:0]            alias_metric;

  // Acquisition sequencer
  wire                   eq_valid;
  wire [`PKD_MAX_LANES-1:0] eq_lane_valid;
  wire                   seq_out_enable;
  wire [2:0]             seq_state;
  wire                   seq_restart;
  wire                   seq_eq_restart;
  wire                   sing_restart;

  // Signal monitors and N0
  wire [31:0]            mon_snr;
  wire [31:0]            mon_evm_pilot;
  wire [31:0]            mon_evm_data;
  wire [15:0]            mon_count;
  wire [23:0]            n0_estimate;
  wire                   n0_estimate_valid;
  wire                   n0_update;
  wire [23:0]            n0_update_value;
  wire [`PKD_BSEQ_W-1:0] n0_update_block;
  wire [`PKD_GEN_W-1:0]  n0_update_gen;

  // Superframe and pilot slip events for the control block's counters
  wire                   sf_sent;
  wire [1:0]             pilot_slip;

  wire [`PKD_CFG_W-1:0]  cfg_active = active_epoch ? cfg_bank1 : cfg_bank0;

  pkd_ctrl #(
      .LANES(LANES)
  ) u_ctrl (
      .clk              (clk),
      .aresetn          (aresetn),
      .presetn          (presetn),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq),
      .cfg_bank0        (cfg_bank0),
      .cfg_bank1        (cfg_bank1),
      .active_epoch     (active_epoch),
      .commit_pending   (commit_pending),
      .commit_start     (commit_start),
      .commit_bank      (commit_bank),
      .epoch_flip       (epoch_flip),
      .out_epoch        (out_epoch),
      .gains_busy       (gains_busy),
      .cond_enable      (cond_enable),
      .cond_dc_shift    (cond_dc_shift),
      .cond_iq_shift    (cond_iq_shift),
      .cond_agc_shift   (cond_agc_shift),
      .cond_agc_target  (cond_agc_target),
      .tim_step         (tim_step),
      .sync_enable      (sync_enable),
      .sync_threshold   (sync_threshold),
      .sync_confirm     (sync_confirm),
      .sync_miss_limit  (sync_miss_limit),
      .freq_step        (freq_step),
      .n0_default       (n0_default),
      .tim_enable       (tim_enable),
      .tim_kp_shift     (tim_kp_shift),
      .tim_ki_shift     (tim_ki_shift),
      .tim_lock         (tim_lock),
      .tim_integral     (tim_integral),
      .agc_settled      (agc_settled),
      .cond_gear        (cond_gear),
      .tap_addr         (tap_addr),
      .tap_wdata        (tap_wdata),
      .tap_write        (tap_write),
      .tap_rdata        (tap_rdata),
      .row_shift        (row_shift),
      .row_shift_symbols(row_shift_symbols),
      .row_reload       (row_reload),
      .bank_reset       (bank_reset),
      .eq_ctrl          (eq_ctrl),
      .eq_step          (eq_step),
      .eq_block         (eq_block),
      .eq_sing          (eq_sing),
      .eq_dd_track      (eq_dd_track),
      .eq_dd_ref_scale  (eq_dd_ref_scale),
      .eq_dd_settle     (eq_dd_settle),
      .eq_status        (eq_status),
      .eq_conv          (eq_conv),
      .eq_conv_status   (eq_conv_status),
      .eq_converged     (eq_converged),
      .sync_state       (sync_state),
      .sync_hypothesis  (sync_hypothesis),
      .sync_xy_offset   (sync_xy_offset),
      .sync_lof         (sync_lof),
      .lock_gen         (lock_gen),
      .sf_discard       (sf_discard),
      .store_loss       (store_loss),
      .freq_acquire     (freq_acquire),
      .freq_loop        (freq_loop),
      .freq_alias       (freq_alias),
      .freq_kp          (freq_kp),
      .freq_ki          (freq_ki),
      .alias_length     (alias_length),
      .alias_threshold  (alias_threshold),
      .nco_step         (nco_step),
      .freq_acq_pending (freq_acq_pending),
      .freq_loop_active (freq_loop_active),
      .alias_down       (alias_down),
      .alias_metric     (alias_metric),
      .eq_valid         (eq_valid),
      .eq_lane_valid    (eq_lane_valid),
      .sing_restart     (sing_restart),
      .freq_acq_done    (freq_acq_done),
      .alias_valid      (alias_valid),
      .alias_false      (alias_false),
      .sf_sent          (sf_sent),
      .pilot_slip       (pilot_slip),
      .seq_state        (seq_state),
      .seq_restart      (seq_restart),
      .seq_eq_restart   (seq_eq_restart),
      .seq_out_enable   (seq_out_enable),
      .alias_step       (alias_step),
      .alias_step_down  (alias_step_down),
      .mon_avg_log2     (mon_avg_log2),
      .n0_feedback      (n0_feedback),
      .mon_snr          (mon_snr),
      .mon_evm_pilot    (mon_evm_pilot),
      .mon_evm_data     (mon_evm_data),
      .mon_count        (mon_count),
      .n0_estimate      (n0_estimate),
      .n0_estimate_valid(n0_estimate_valid)
  );

  // ==========================================================================
  // Input conditioning
  // ==========================================================================
  wire                   cond_valid;
  wire [COND_BEAT_W-1:0] cond_data;

  pkd_input_cond #(
      .LANES(LANES)
  ) u_input_cond (
      .clk            (clk),
      .aresetn        (aresetn),
      .s_valid        (in_valid),
      .s_data         (s_axis_tdata),
      .cond_enable    (cond_enable),
      .cond_dc_shift  (cond_dc_shift),
      .cond_iq_shift  (cond_iq_shift),
      .cond_agc_shift (cond_agc_shift),
      .cond_agc_target(cond_agc_target),
      .m_valid        (cond_valid),
      .m_data         (cond_data),
      .agc_settled    (agc_settled),
      .cond_gear      (cond_gear)
  );

  // ==========================================================================
  // Timing recovery
  // ==========================================================================
  wire                        half_valid;
  wire [`PKD_MAX_LANES-1:0]   half_lane_valid;
  wire [`PKD_LANE_W-1:0]      half_head_lane;
  wire [HALF_BEAT_W-1:0]      half_data;

  pkd_timing_rec #(
      .LANES(LANES)
  ) u_timing_rec (
      .clk         (clk),
      .aresetn     (aresetn),
      .s_valid     (cond_valid),
      .s_data      (cond_data),
      .tim_step    (tim_step),
      .tim_enable  (tim_enable),
      .tim_kp_shift(tim_kp_shift),
      .tim_ki_shift(tim_ki_shift),
      .seq_state   (seq_state),
      .seq_restart (seq_restart),
      .tim_lock    (tim_lock),
      .tim_integral(tim_integral),
      .m_valid     (half_valid),
      .m_lane_valid(half_lane_valid),
      .m_head_lane (half_head_lane),
      .m_data      (half_data)
  );

  // ==========================================================================
  // MIMO equalizer and tap bank
  // ==========================================================================
  wire [TAPS_W-1:0]           taps;
  wire                        taps_load;
  wire [`PKD_LANE_W-1:0]      eq_head_lane;
  wire [SYM_BEAT_W-1:0]       eq_data;

  wire                        sync_same_training;

  // Decision-directed terms from phase output, and the regressor of each
  // beat on its way into the store
  wire                           dd_valid;
  wire                           dd_pilot;
  wire [`PKD_EQ_ERROR_BUS_W-1:0] dd_error;
  wire [`PKD_EQ_REG_W-1:0]       dd_regressor;
  wire                           derot_valid;
  wire [`PKD_TAG_W-1:0]          derot_tag;
  wire                           st_reg_valid;
  wire [`PKD_EQ_REG_W-1:0]       st_regressor;

  pkd_eq_adapt #(
      .LANES(LANES)
  ) u_eq_adapt (
      .clk              (clk),
      .aresetn          (aresetn),
      .cfg_active       (cfg_active),
      .tap_addr         (tap_addr),
      .tap_wdata        (tap_wdata),
      .tap_write        (tap_write),
      .tap_rdata        (tap_rdata),
      .row_shift        (row_shift),
      .row_shift_symbols(row_shift_symbols),
      .row_reload       (row_reload),
      .bank_reset       (bank_reset),
      .taps             (taps),
      .taps_load        (taps_load),
      .s_valid          (half_valid),
      .s_lane_valid     (half_lane_valid),
      .s_head_lane      (half_head_lane),
      .s_data           (half_data),
      .y_valid          (eq_valid),
      .y_data           (eq_data),
      .seq_state        (seq_state),
      .seq_restart      (seq_restart),
      .seq_eq_restart   (seq_eq_restart),
      .eq_ctrl          (eq_ctrl),
      .eq_step          (eq_step),
      .eq_block         (eq_block),
      .eq_sing          (eq_sing),
      .eq_conv          (eq_conv),
      .eq_dd_track      (eq_dd_track),
      .eq_dd_settle     (eq_dd_settle),
      .eq_status        (eq_status),
      .eq_conv_status   (eq_conv_status),
      .eq_converged     (eq_converged),
      .sync_same_training(sync_same_training),
      .sing_restart     (sing_restart),
      .dd_valid         (dd_valid),
      .dd_pilot         (dd_pilot),
      .dd_error         (dd_error),
      .dd_regressor     (dd_regressor),
      .st_valid         (derot_valid),
      .st_tag           (derot_tag),
      .st_reg_valid     (st_reg_valid),
      .st_regressor     (st_regressor)
  );

  pkd_mimo_eq #(
      .LANES(LANES)
  ) u_mimo_eq (
      .clk         (clk),
      .aresetn     (aresetn),
      .s_valid     (half_valid),
      .s_lane_valid(half_lane_valid),
      .s_head_lane (half_head_lane),
      .s_data      (half_data),
      .taps        (taps),
      .taps_load   (taps_load),
      .m_valid     (eq_valid),
      .m_lane_valid(eq_lane_valid),
      .m_head_lane (eq_head_lane),
      .m_data      (eq_data)
  );

  // ==========================================================================
  // Frame sync
  // ==========================================================================
  wire                        sync_valid;
  wire [SYM_BEAT_W-1:0]       sync_data;
  wire [`PKD_TAG_W-1:0]       sync_tag;

  pkd_frame_sync #(
      .LANES(LANES)
  ) u_frame_sync (
      .clk            (clk),
      .aresetn        (aresetn),
      .s_valid        (eq_valid),
      .s_lane_valid   (eq_lane_valid),
      .s_head_lane    (eq_head_lane),
      .s_data         (eq_data),
      .cfg_bank0      (cfg_bank0),
      .cfg_bank1      (cfg_bank1),
      .active_epoch   (active_epoch),
      .commit_pending (commit_pending),
      .sync_enable    (sync_enable),
      .sync_threshold (sync_threshold),
      .sync_confirm   (sync_confirm),
      .sync_miss_limit(sync_miss_limit),
      .epoch_flip     (epoch_flip),
      .m_valid        (sync_valid),
      .m_data         (sync_data),
      .m_tag          (sync_tag),
      .sync_state     (sync_state),
      .sync_hypothesis(sync_hypothesis),
      .sync_xy_offset (sync_xy_offset),
      .sync_lof       (sync_lof),
      .lock_gen       (lock_gen),
      .sync_same_training(sync_same_training)
  );

  // ==========================================================================
  // Frequency recovery and pilot phases
  // ==========================================================================
  wire [SYM_BEAT_W-1:0]       derot_data;
  wire [PHASE_W*LANES-1:0]    derot_nco_phase;
  wire                        pilot_valid;
  wire [`PKD_PHASE_W-1:0]     pilot_phase_x;
  wire [`PKD_PHASE_W-1:0]     pilot_phase_y;
  wire [`PKD_BSEQ_W-1:0]      pilot_block_seq;
  wire                        pilot_sf;
  wire                        pilot_epoch;
  wire [`PKD_GEN_W-1:0]       pilot_gen;

  pkd_freq_rec #(
      .LANES(LANES)
  ) u_freq_rec (
      .clk            (clk),
      .aresetn        (aresetn),
      .s_valid        (sync_valid),
      .s_data         (sync_data),
      .s_tag          (sync_tag),
      .cfg_bank0      (cfg_bank0),
      .cfg_bank1      (cfg_bank1),
      .freq_step      (freq_step),
      .freq_acquire   (freq_acquire),
      .freq_loop      (freq_loop),
      .freq_alias     (freq_alias),
      .freq_kp        (freq_kp),
      .freq_ki        (freq_ki),
      .seq_state      (seq_state),
      .seq_restart    (seq_restart),
      .alias_step     (alias_step),
      .alias_step_down(alias_step_down),
      .m_valid        (derot_valid),
      .m_data         (derot_data),
      .m_tag          (derot_tag),
      .m_nco_phase    (derot_nco_phase),
      .pilot_valid    (pilot_valid),
      .pilot_phase_x  (pilot_phase_x),
      .pilot_phase_y  (pilot_phase_y),
      .pilot_block_seq(pilot_block_seq),
      .pilot_sf       (pilot_sf),
      .pilot_epoch    (pilot_epoch),
      .pilot_gen      (pilot_gen),
      .nco_step       (nco_step),
      .freq_acq_done  (freq_acq_done),
      .freq_acq_pending(freq_acq_pending),
      .freq_loop_active(freq_loop_active),
      .alias_run      (alias_run),
      .alias_restart  (alias_restart)
  );

  // ==========================================================================
  // Kalman smoother
  // ==========================================================================
  wire                        rec_valid;
  wire [`PKD_REC_W-1:0]       rec_data;

  pkd_kalman u_kalman (
      .clk            (clk),
      .aresetn        (aresetn),
      .pilot_valid    (pilot_valid),
      .pilot_phase_x  (pilot_phase_x),
      .pilot_phase_y  (pilot_phase_y),
      .pilot_block_seq(pilot_block_seq),
      .pilot_sf       (pilot_sf),
      .pilot_epoch    (pilot_epoch),
      .pilot_gen      (pilot_gen),
      .cfg_bank0      (cfg_bank0),
      .cfg_bank1      (cfg_bank1),
      .commit_start   (commit_start),
      .commit_bank    (commit_bank),
      .n0_default     (n0_default),
      .n0_feedback    (n0_feedback),
      .n0_update      (n0_update),
      .n0_update_value(n0_update_value),
      .n0_update_block(n0_update_block),
      .n0_update_gen  (n0_update_gen),
      .lock_gen       (lock_gen),
      .rec_valid      (rec_valid),
      .rec_data       (rec_data),
      .gains_busy     (gains_busy)
  );

  // ==========================================================================
  // Lookahead store
  // ==========================================================================
  wire                        store_valid;
  wire [SYM_BEAT_W-1:0]       store_data;
  wire [`PKD_TAG_W-1:0]       store_tag;
  wire [`PKD_REC_W-1:0]       store_rec_head;
  wire [`PKD_REC_W-1:0]       store_rec_next;
  wire                        store_reg_valid;
  wire [`PKD_EQ_REG_W-1:0]    store_regressor;
  wire [15:0]                 store_reg_phase;

  pkd_sym_store #(
      .LANES(LANES)
  ) u_sym_store (
      .clk       (clk),
      .aresetn   (aresetn),
      .s_valid   (derot_valid),
      .s_data    (derot_data),
      .s_tag     (derot_tag),
      .s_nco_phase(derot_nco_phase),
      .s_reg_valid(st_reg_valid),
      .s_regressor(st_regressor),
      .rec_valid (rec_valid),
      .rec_data  (rec_data),
      .lock_gen  (lock_gen),
      .m_valid   (store_valid),
      .m_data    (store_data),
      .m_tag     (store_tag),
      .m_rec_head(store_rec_head),
      .m_rec_next(store_rec_next),
      .m_reg_valid(store_reg_valid),
      .m_regressor(store_regressor),
      .m_reg_phase(store_reg_phase),
      .loss_rows (store_loss)
  );

  // ==========================================================================
  // Alias check on the rows leaving the store
  // ==========================================================================
  pkd_alias_check #(
      .LANES(LANES)
  ) u_alias_check (
      .clk            (clk),
      .aresetn        (aresetn),
      .s_valid        (store_valid),
      .s_data         (store_data),
      .s_tag          (store_tag),
      .s_rec_head     (store_rec_head),
      .s_rec_next     (store_rec_next),
      .cfg_bank0      (cfg_bank0),
      .cfg_bank1      (cfg_bank1),
      .alias_run      (alias_run),
      .alias_restart  (alias_restart),
      .alias_length   (alias_length),
      .alias_threshold(alias_threshold),
      .alias_valid    (alias_valid),
      .alias_false    (alias_false),
      .alias_down     (alias_down),
      .alias_metric   (alias_metric)
  );

  // ==========================================================================
  // Prior and EM
  // ==========================================================================
  wire                        em_valid;
  wire [SYM_BEAT_W-1:0]       em_data;
  wire [`PKD_TAG_W-1:0]       em_tag;
  wire [PHASE_BEAT_W-1:0]     em_phase;
  wire [23:0]                 em_llr_scale;
  wire                        em_reg_valid;
  wire [`PKD_EQ_REG_W-1:0]    em_regressor;
  wire [15:0]                 em_reg_phase;

  // The row regressor passes the EM pipeline beside it.
  pkd_eq_reg_delay #(
      .DELAY(EM_LATENCY)
  ) u_eq_reg_delay (
      .clk        (clk),
      .aresetn    (aresetn),
      .s_valid    (store_valid),
      .s_reg_valid(store_reg_valid),
      .s_reg_phase(store_reg_phase),
      .s_regressor(store_regressor),
      .m_reg_valid(em_reg_valid),
      .m_reg_phase(em_reg_phase),
      .m_regressor(em_regressor)
  );

  pkd_em #(
      .LANES(LANES)
  ) u_em (
      .clk        (clk),
      .aresetn    (aresetn),
      .s_valid    (store_valid),
      .s_data     (store_data),
      .s_tag      (store_tag),
      .s_rec_head (store_rec_head),
      .s_rec_next (store_rec_next),
      .cfg_bank0  (cfg_bank0),
      .cfg_bank1  (cfg_bank1),
      .m_valid    (em_valid),
      .m_data     (em_data),
      .m_tag      (em_tag),
      .m_phase    (em_phase),
      .m_llr_scale(em_llr_scale)
  );

  // ==========================================================================
  // Phase output
  // ==========================================================================
  wire                        out_valid;
  wire [SYM_BEAT_W-1:0]       out_data;
  wire [`PKD_TAG_W-1:0]       out_tag;
  wire [23:0]                 out_llr_scale;

  // The final phases feed the decision-directed error of equalizer
  // adaptation, which is not built yet.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PHASE_BEAT_W-1:0]     out_phase;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SYM_BEAT_W-1:0]       out_decision;

  pkd_phase_out #(
      .LANES(LANES)
  ) u_phase_out (
      .clk        (clk),
      .aresetn    (aresetn),
      .s_valid    (em_valid),
      .s_data     (em_data),
      .s_tag      (em_tag),
      .s_phase    (em_phase),
      .s_llr_scale(em_llr_scale),
      .cfg_bank0  (cfg_bank0),
      .cfg_bank1  (cfg_bank1),
      .m_valid    (out_valid),
      .m_data     (out_data),
      .m_tag      (out_tag),
      .m_phase    (out_phase),
      .m_decision (out_decision),
      .m_llr_scale(out_llr_scale),
      .s_reg_valid(em_reg_valid),
      .s_regressor(em_regressor),
      .s_reg_phase(em_reg_phase),
      .sync_hypothesis(sync_hypothesis),
      .dd_ref_scale(eq_dd_ref_scale),
      .m_dd_valid (dd_valid),
      .m_dd_pilot (dd_pilot),
      .m_dd_error (dd_error),
      .m_dd_regressor(dd_regressor)
  );

  // ==========================================================================
  // Demapper and output stage
  // ==========================================================================
  // In MANUAL the sequencer passes frame lock through
  wire out_enable = seq_out_enable;

  pkd_demap #(
      .LANES(LANES)
  ) u_demap (
      .clk          (clk),
      .aresetn      (aresetn),
      .s_valid      (out_valid),
      .s_data       (out_data),
      .s_tag        (out_tag),
      .s_llr_scale  (out_llr_scale),
      .cfg_bank0    (cfg_bank0),
      .cfg_bank1    (cfg_bank1),
      .s_decision   (out_decision),
      .out_enable   (out_enable),
      .lock_gen     (lock_gen),
      .mon_avg_log2 (mon_avg_log2),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .out_epoch        (out_epoch),
      .sf_discard       (sf_discard),
      .sf_sent          (sf_sent),
      .pilot_slip       (pilot_slip),
      .mon_snr          (mon_snr),
      .mon_evm_pilot    (mon_evm_pilot),
      .mon_evm_data     (mon_evm_data),
      .mon_count        (mon_count),
      .n0_estimate      (n0_estimate),
      .n0_estimate_valid(n0_estimate_valid),
      .n0_update        (n0_update),
      .n0_update_value  (n0_update_value),
      .n0_update_block  (n0_update_block),
      .n0_update_gen    (n0_update_gen)
  );

endmodule
