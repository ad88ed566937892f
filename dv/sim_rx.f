-f ../rtl/pkd_rx.f
sim_models/fakeram7_64x256.v
checkers/pkd_chk_run_cycles.sv
checkers/pkd_alias_check_chk.sv
checkers/pkd_ctrl_chk.sv
checkers/pkd_demap_chk.sv
checkers/pkd_demap_mon_chk.sv
checkers/pkd_em_chk.sv
checkers/pkd_em_prior_chk.sv
checkers/pkd_eq_adapt_chk.sv
checkers/pkd_eq_conv_chk.sv
checkers/pkd_frame_sync_chk.sv
checkers/pkd_freq_loop_chk.sv
checkers/pkd_freq_rec_chk.sv
checkers/pkd_freq_train_chk.sv
checkers/pkd_input_cond_chk.sv
checkers/pkd_kalman_chk.sv
checkers/pkd_mimo_eq_chk.sv
checkers/pkd_phase_out_chk.sv
checkers/pkd_sym_store_chk.sv
checkers/pkd_timing_rec_chk.sv
