TESTS += cdc_fifo cdc_fifo_x

test-cdc_fifo:
	$(call vl_build,cdc_fifo,dv/cdc_fifo/tb.f,tb_cdc_fifo)
	$(BUILD)/cdc_fifo/Vtb_cdc_fifo $(VL_RUN_FLAGS)

# The FIFO is mapped to generic gates, and every sequential cell becomes a
# plain flop with its reset in the logic in front of it, so an unknown state
# is not hidden by an if statement in the simulator.
CDC_FIFO_X_RTL := rtl/pkg/sgn_pkg.sv rtl/common/sgn_sync.sv rtl/common/sgn_sync_bus.sv rtl/fe/sgn_cdc_fifo.sv

test-cdc_fifo_x:
	mkdir -p $(BUILD)/cdc_fifo_x
	$(YOSYS) -q -l $(BUILD)/cdc_fifo_x/yosys.log \
		-p "read_slang --ignore-assertions $(CDC_FIFO_X_RTL) --top sgn_cdc_fifo" \
		-p "synth -flatten -top sgn_cdc_fifo; dfflegalize -cell \$$_DFF_P_ x; opt_clean" \
		-p "write_verilog -noattr $(BUILD)/cdc_fifo_x/sgn_cdc_fifo_gates.v" > /dev/null
	$(IVERILOG) -g2012 -o $(BUILD)/cdc_fifo_x/tb.vvp rtl/pkg/sgn_pkg.sv \
		$(BUILD)/cdc_fifo_x/sgn_cdc_fifo_gates.v dv/cdc_fifo/tb_cdc_fifo_x.sv
	$(VVP) -n $(BUILD)/cdc_fifo_x/tb.vvp
