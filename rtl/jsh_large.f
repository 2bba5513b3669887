rtl/jsh_pkg.sv
rtl/jsh_loop_tables_pkg.sv
rtl/jsh_cal_tables_pkg.sv
rtl/jsh_loop_pkg.sv
rtl/jsh_acq_pkg.sv
rtl/jsh_mtm_pkg.sv
rtl/jsh_acq_tables_pkg.sv
rtl/jsh_fft_corr_pkg.sv
rtl/common/jsh_sync.sv
rtl/common/jsh_reset_seen.sv
rtl/common/jsh_reset_handshake.sv
rtl/common/jsh_async_fifo.sv
rtl/common/jsh_sync_fifo.sv
rtl/common/jsh_ram_sp.sv
rtl/common/jsh_ram_1r1w.sv
rtl/jsh_sample_fmt.sv
rtl/jsh_agc.sv
rtl/jsh_sample_ring.sv
rtl/jsh_blanker.sv
rtl/jsh_notch_rom.sv
rtl/jsh_notch.sv
rtl/jsh_notch_cascade.sv
rtl/jsh_sample_in_regs.sv
rtl/jsh_sample_in.sv
rtl/jsh_code_state_rom.sv
rtl/jsh_sched_regs.sv
rtl/jsh_sched_admit.sv
rtl/jsh_sched_snapshot.sv
rtl/jsh_sched_start.sv
rtl/jsh_sched_cmd.sv
rtl/jsh_sched_chan.sv
rtl/jsh_sched_rr.sv
rtl/jsh_sched_events.sv
rtl/jsh_lane_sched.sv
rtl/jsh_sincos_rom.sv
rtl/jsh_lane_dp.sv
rtl/jsh_lane_fetch.sv
rtl/jsh_lane_events.sv
rtl/jsh_corr_lane.sv
rtl/jsh_event_merge.sv
rtl/jsh_nco_words.sv
rtl/jsh_bias_table.sv
rtl/jsh_nco_bank.sv
rtl/jsh_cordic.sv
rtl/jsh_loop_mul.sv
rtl/jsh_loop_regs.sv
rtl/jsh_loop_filter.sv
rtl/jsh_loop_cn0.sv
rtl/jsh_loop_cal.sv
rtl/jsh_loop_units.sv
rtl/jsh_loop_window.sv
rtl/jsh_loop_calc.sv
rtl/jsh_loop_proc.sv
rtl/jsh_mtm_sync.sv
rtl/jsh_mtm_symbol.sv
rtl/jsh_mtm_regs.sv
rtl/jsh_meander.sv
rtl/jsh_tic_gen.sv
rtl/jsh_rec_writer.sv
rtl/jsh_rec_former.sv
rtl/jsh_meas.sv
rtl/jsh_acq_regs.sv
rtl/jsh_acq_capture.sv
rtl/jsh_acq_readback.sv
rtl/jsh_acq_mixer.sv
rtl/jsh_acq_resampler.sv
rtl/jsh_acq_bb_ram.sv
rtl/jsh_acq_front.sv
rtl/jsh_fft_corr_code_rom.sv
rtl/jsh_fft_corr_code.sv
rtl/jsh_fft_corr_phase_rom.sv
rtl/jsh_fft_corr_mul.sv
rtl/jsh_fft_corr_acc.sv
rtl/jsh_fft_corr_peak.sv
rtl/jsh_fft_corr_merge.sv
rtl/jsh_fft_corr_writer.sv
rtl/jsh_fft_corr.sv
rtl/jsh_axi_master.sv
rtl/jsh_fft_twiddle_rom.sv
rtl/jsh_fft_bf.sv
rtl/jsh_fft_twiddle.sv
rtl/jsh_fft.sv
rtl/jsh_cal_sine_rom.sv
rtl/jsh_cal_gen.sv
rtl/jsh_cal_phase.sv
rtl/jsh_cal_port_owner.sv
rtl/jsh_cal_config.sv
rtl/jsh_cal_results.sv
rtl/jsh_cal_markers.sv
rtl/jsh_cal_batch.sv
rtl/jsh_cal_outcome.sv
rtl/jsh_cal_commit.sv
rtl/jsh_cal_requests.sv
rtl/jsh_cal_run.sv
rtl/jsh_cal_seq.sv
rtl/jsh_host_regs.sv
rtl/jsh_top.sv
