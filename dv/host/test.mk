TESTS += host host_exokay
HOST_BIN := $(BUILD)/v_unit/host/Vtb_host
HOST_SRC := rtl/pkg/sgn_pkg.sv rtl/acq/sgn_acq_pkg.sv rtl/lock/sgn_lock_pkg.sv $(wildcard rtl/host/sgn_regs*.sv) rtl/host/sgn_rec_writer.sv \
	dv/tb/sgn_tb_pkg.sv dv/tb/sgn_tb_axil_master.sv dv/tb/sgn_tb_axi_mem.sv \
	dv/host/tb_host.sv dv/host/tb.f $(wildcard dv/macros/*)

$(HOST_BIN): $(HOST_SRC)
	$(call vl_build,v_unit/host,dv/host/tb.f,tb_host)

test-host: $(HOST_BIN)
	$(HOST_BIN) $(VL_RUN_FLAGS)

# An EXOKAY response is success, so the writer must commit past it.
test-host_exokay: $(HOST_BIN)
	$(HOST_BIN) $(VL_RUN_FLAGS) +exokay
