TESTS += regs_header

test-regs_header:
	$(PYTHON) sw/check_regs_header.py
