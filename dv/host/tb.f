--timescale 1ps/1ps
rtl/pkg/sgn_pkg.sv
dv/tb/sgn_tb_pkg.sv
-y rtl/common
rtl/host/sgn_regs.sv
rtl/host/sgn_rec_writer.sv
dv/tb/sgn_tb_axil_master.sv
dv/tb/sgn_tb_axi_mem.sv
dv/host/tb_host.sv
