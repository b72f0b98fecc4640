--timescale 1ps/1ps
rtl/pkg/sgn_pkg.sv
rtl/acq/sgn_acq_pkg.sv
rtl/lock/sgn_lock_pkg.sv
dv/tb/sgn_tb_pkg.sv
-y rtl/common
-f dv/macros/macros.f
rtl/host/sgn_regs_pkg.sv
rtl/host/sgn_regs_axil.sv
rtl/host/sgn_regs_file.sv
rtl/host/sgn_regs_status.sv
rtl/host/sgn_regs_lock.sv
rtl/host/sgn_regs.sv
rtl/host/sgn_rec_writer.sv
dv/tb/sgn_tb_axil_master.sv
dv/tb/sgn_tb_axi_mem.sv
dv/host/tb_host.sv
