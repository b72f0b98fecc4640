rtl/pkg/sgn_pkg.sv
rtl/acq/sgn_acq_pkg.sv
rtl/common/sgn_ram_sp.sv
rtl/acq/sgn_fft_twiddle.sv
rtl/acq/sgn_fft_delay.sv
rtl/acq/sgn_fft_stage.sv
rtl/acq/sgn_fft_r22.sv
-f dv/macros/macros.f
dv/fft/tb_fft.sv
