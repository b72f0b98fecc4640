// PACKAGES
rtl/pkg/sgn_pkg.sv
rtl/acq/sgn_acq_pkg.sv
rtl/lock/sgn_lock_pkg.sv
// COMMON WRAPPERS
rtl/common/sgn_sync.sv
rtl/common/sgn_sync_bus.sv
rtl/common/sgn_ram_sp.sv
rtl/common/sgn_ram_2p.sv
rtl/common/sgn_fifo.sv
rtl/common/sgn_mul32.sv
// SAMPLE INTERFACE
rtl/fe/sgn_fe_capture.sv
rtl/fe/sgn_cdc_fifo.sv
rtl/fe/sgn_sample_cond.sv
rtl/fe/sgn_block_buf.sv
rtl/fe/sgn_block_seq.sv
// CORRELATOR ARRAY
rtl/corr/sgn_corr_pkg.sv
rtl/corr/sgn_corr_cram.sv
rtl/corr/sgn_corr_ctx.sv
rtl/corr/sgn_code_gen.sv
rtl/corr/sgn_corr_prep.sv
rtl/corr/sgn_corr_nco.sv
rtl/corr/sgn_corr_accum.sv
rtl/corr/sgn_corr_engine.sv
rtl/corr/sgn_code_ram.sv
rtl/corr/sgn_corr_array.sv
rtl/corr/sgn_cmd_arbiter.sv
rtl/corr/sgn_dump_collect.sv
// LOOP PROCESSOR
rtl/tlp/sgn_tlp_pkg.sv
rtl/tlp/sgn_cordic.sv
rtl/tlp/sgn_tlp_add.sv
rtl/tlp/sgn_tlp_mul.sv
rtl/tlp/sgn_tlp_mod.sv
rtl/tlp/sgn_tlp_disc.sv
rtl/tlp/sgn_tlp_filter.sv
rtl/tlp/sgn_tlp_dump.sv
rtl/tlp/sgn_tlp.sv
// HOST INTERFACE
rtl/host/sgn_regs_pkg.sv
rtl/host/sgn_regs_axil.sv
rtl/host/sgn_regs_file.sv
rtl/host/sgn_regs_status.sv
rtl/host/sgn_regs_lock.sv
rtl/host/sgn_regs.sv
rtl/host/sgn_meas_latch.sv
rtl/host/sgn_rec_writer.sv
// ACQUISITION
rtl/acq/sgn_acq_resampler.sv
rtl/acq/sgn_acq_capture.sv
rtl/acq/sgn_acq_codegen.sv
rtl/acq/sgn_fft_twiddle.sv
rtl/acq/sgn_fft_delay.sv
rtl/acq/sgn_fft_stage.sv
rtl/acq/sgn_fft_r22.sv
rtl/acq/sgn_acq_sched.sv
rtl/acq/sgn_acq_xcorr.sv
rtl/acq/sgn_acq_accum.sv
rtl/acq/sgn_acq_peak.sv
rtl/acq/sgn_acq_queue.sv
rtl/acq/sgn_acq_arm.sv
rtl/acq/sgn_acq_ctrl.sv
rtl/acq/sgn_acq.sv
// LOCK MONITOR AND RECOVERY
rtl/lock/sgn_lock_mon_pkg.sv
rtl/lock/sgn_rec_pkg.sv
rtl/lock/sgn_lock_add.sv
rtl/lock/sgn_lock_cn0.sv
rtl/lock/sgn_lock_track.sv
rtl/lock/sgn_lock_array.sv
rtl/lock/sgn_lock_xcorr.sv
rtl/lock/sgn_lock_secsync.sv
rtl/lock/sgn_lock_mon.sv
rtl/lock/sgn_rec_intake.sv
rtl/lock/sgn_rec_req.sv
rtl/lock/sgn_rec_chan.sv
rtl/lock/sgn_rec_job.sv
rtl/lock/sgn_rec_partner.sv
rtl/lock/sgn_recovery_seq.sv
// TOP
rtl/top/sgn_top.sv
