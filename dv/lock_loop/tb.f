rtl/pkg/sgn_pkg.sv
rtl/acq/sgn_acq_pkg.sv
rtl/lock/sgn_lock_pkg.sv
rtl/tlp/sgn_tlp_pkg.sv
rtl/lock/sgn_lock_mon_pkg.sv
rtl/lock/sgn_rec_pkg.sv
dv/tlp/tlp_tb_pkg.sv
dv/lock_loop/lock_tb_pkg.sv
+incdir+dv/lock_loop
-y rtl/lock
-y rtl/tlp
-y rtl/common
-f dv/macros/macros.f
dv/lock_loop/tb_lock_loop.sv
