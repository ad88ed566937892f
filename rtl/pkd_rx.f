+incdir+.
pkd_alias_check.v
pkd_cmul.v
pkd_cordic.v
pkd_ctrl.v
pkd_ctrl_adapt.v
pkd_ctrl_block.v
pkd_ctrl_commit.v
pkd_ctrl_counters.v
pkd_ctrl_freq.v
pkd_ctrl_irq.v
pkd_ctrl_monitor.v
pkd_ctrl_regs.v
pkd_ctrl_seq.v
pkd_ctrl_seq_fields.v
pkd_ctrl_timing.v
pkd_demap.v
pkd_demap_llr.v
pkd_delay.v
pkd_demap_mon.v
pkd_em.v
pkd_em_exp_rom.v
pkd_em_iter.v
pkd_em_lane.v
pkd_em_prior.v
pkd_em_soft.v
pkd_eq_adapt.v
pkd_eq_blind.v
pkd_eq_conv.v
pkd_eq_block_count.v
pkd_eq_gradient.v
pkd_eq_reg_delay.v
pkd_eq_sing.v
pkd_eq_store_reg.v
pkd_eq_window.v
pkd_farrow.v
pkd_farrow_horner.v
pkd_frame_sync.v
pkd_freq_loop.v
pkd_freq_rec.v
pkd_freq_train.v
pkd_gardner.v
pkd_gardner_loop.v
pkd_gardner_sum.v
pkd_gearbox.v
pkd_input_cond.v
pkd_input_cond_pol.v
pkd_input_cond_sum.v
pkd_kalman.v
pkd_kalman_bwd.v
pkd_kalman_fwd.v
pkd_kalman_gain.v
pkd_kalman_pilots.v
pkd_kalman_slots.v
pkd_mimo_eq.v
pkd_out_fifo.v
pkd_out_stage.v
pkd_pair_fifo.v
pkd_phase_dd.v
pkd_phase_out.v
pkd_phase_prefix.v
pkd_phase_slice.v
pkd_ram_sp.v
pkd_recip.v
pkd_rx.v
pkd_seq_div.v
pkd_sincos.v
pkd_sincos_rom.v
pkd_store_pack.v
pkd_sym_store.v
pkd_sync_corr.v
pkd_sync_ctrl.v
pkd_sync_tag.v
pkd_timing_nco.v
pkd_timing_rec.v
