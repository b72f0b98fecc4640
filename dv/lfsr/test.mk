TESTS += lfsr

test-lfsr:
	mkdir -p $(BUILD)/lfsr
	$(PYTHON) dv/lfsr/test_lfsr.py | tee $(BUILD)/lfsr/test.log
