rtl/pkg/sgn_pkg.sv
rtl/acq/sgn_acq_pkg.sv
rtl/tlp/sgn_tlp_pkg.sv
rtl/lock/sgn_lock_pkg.sv
rtl/lock/sgn_lock_mon_pkg.sv
-y rtl/lock
-y rtl/tlp
-y rtl/common
-f dv/macros/macros.f
dv/lock/tb_lock_mon.sv
