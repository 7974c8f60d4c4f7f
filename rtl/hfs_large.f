+define+HFS_BUILD_LARGE
rtl/hfs_pkg.sv
rtl/hfs_fft_pkg.sv
rtl/hfs_trk_pkg.sv
rtl/hfs_chest_pkg.sv
rtl/hfs_acq.sv
rtl/hfs_acq_alias.sv
rtl/hfs_acq_issue.sv
rtl/hfs_acq_lock.sv
rtl/hfs_acq_search.sv
rtl/hfs_acq_echo.sv
rtl/hfs_acq_echo_rank.sv
rtl/hfs_acq_ident.sv
rtl/hfs_acq_metric.sv
rtl/hfs_acq_peak.sv
rtl/hfs_async_fifo.sv
rtl/hfs_chest.sv
rtl/hfs_chest_drift.sv
rtl/hfs_chest_floor.sv
rtl/hfs_chest_gain.sv
rtl/hfs_chest_gain_rom.sv
rtl/hfs_chest_sweep.sv
rtl/hfs_chest_align.sv
rtl/hfs_chest_average.sv
rtl/hfs_chest_select.sv
rtl/hfs_chest_emit.sv
rtl/hfs_chest_zech.sv
rtl/hfs_chest_cancel.sv
rtl/hfs_chest_lane.sv
rtl/hfs_chest_phasor.sv
rtl/hfs_chest_resid.sv
rtl/hfs_chest_scale.sv
rtl/hfs_chest_far.sv
rtl/hfs_chest_fit.sv
rtl/hfs_chest_send.sv
rtl/hfs_chest_slots.sv
rtl/hfs_chest_walk.sv
rtl/hfs_chest_pulse_rom.sv
rtl/hfs_chest_topn.sv
rtl/hfs_chipgen.sv
rtl/hfs_clkgate.sv
rtl/hfs_cordic.sv
rtl/hfs_corr.sv
rtl/hfs_corr_lanes.sv
rtl/hfs_eq.sv
rtl/hfs_eq_mer.sv
rtl/hfs_eq_recip.sv
rtl/hfs_eq_seed_rom.sv
rtl/hfs_fe.sv
rtl/hfs_fe_agc.sv
rtl/hfs_fe_dc.sv
rtl/hfs_fe_hold.sv
rtl/hfs_fe_iq.sv
rtl/hfs_fft.sv
rtl/hfs_fft_bound.sv
rtl/hfs_fft_cmul.sv
rtl/hfs_fft_kernel3.sv
rtl/hfs_fft_kernel4.sv
rtl/hfs_fft_kernel5.sv
rtl/hfs_fft_kernel7.sv
rtl/hfs_fft_scale.sv
rtl/hfs_fft_twiddle.sv
rtl/hfs_fft_twiddle_rom.sv
rtl/hfs_hs_sync.sv
rtl/hfs_lfsr.sv
rtl/hfs_pnr.sv
rtl/hfs_ram_1r1w.sv
rtl/hfs_ram_sp.sv
rtl/hfs_regs.sv
rtl/hfs_regs_commit.sv
rtl/hfs_regs_snap.sv
rtl/hfs_rsmp.sv
rtl/hfs_rsmp_aa.sv
rtl/hfs_rsmp_farrow.sv
rtl/hfs_rsmp_mf.sv
rtl/hfs_rsmp_nco.sv
rtl/hfs_rst_sync.sv
rtl/hfs_sched.sv
rtl/hfs_sched_bufs.sv
rtl/hfs_sched_load.sv
rtl/hfs_sched_out.sv
rtl/hfs_sched_taps.sv
rtl/hfs_sync.sv
rtl/hfs_trk_intake.sv
rtl/hfs_trk_carrier.sv
rtl/hfs_trk_timing.sv
rtl/hfs_trk_engine.sv
rtl/hfs_trk.sv
rtl/hfs_top.sv
