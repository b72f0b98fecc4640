TESTS += cdc_fifo

test-cdc_fifo:
	$(call vl_build,cdc_fifo,dv/cdc_fifo/tb.f,tb_cdc_fifo)
	$(BUILD)/cdc_fifo/Vtb_cdc_fifo $(VL_RUN_FLAGS)
