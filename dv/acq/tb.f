rtl/pkg/sgn_pkg.sv
rtl/acq/sgn_acq_pkg.sv
rtl/common/sgn_sync.sv
rtl/common/sgn_sync_bus.sv
rtl/common/sgn_ram_sp.sv
rtl/common/sgn_ram_2p.sv
rtl/common/sgn_fifo.sv
rtl/common/sgn_mul32.sv
rtl/acq/sgn_fft_twiddle.sv
rtl/acq/sgn_fft_delay.sv
rtl/acq/sgn_fft_stage.sv
rtl/acq/sgn_fft_r22.sv
rtl/acq/sgn_acq_resampler.sv
rtl/acq/sgn_acq_capture.sv
rtl/acq/sgn_acq_codegen.sv
rtl/acq/sgn_acq_sched.sv
rtl/acq/sgn_acq_xcorr.sv
rtl/acq/sgn_acq_accum.sv
rtl/acq/sgn_acq_peak.sv
rtl/acq/sgn_acq_queue.sv
rtl/acq/sgn_acq_arm.sv
rtl/acq/sgn_acq_ctrl.sv
rtl/acq/sgn_acq.sv
-f dv/macros/macros.f
dv/acq/tb_acq.sv
