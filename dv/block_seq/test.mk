TESTS += block_seq

test-block_seq:
	$(call vl_build,v_unit/block_seq,dv/block_seq/tb.f,tb_block_seq)
	$(BUILD)/v_unit/block_seq/Vtb_block_seq $(VL_RUN_FLAGS)
