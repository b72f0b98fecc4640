TESTS += tlp tlp_jitter

# Both targets share one testbench build. Each case is generated, run in the
# closed loop and checked against the model; test-tlp fails at the end if any
# case failed, so one failure does not hide the others.
TLP_BUILD := $(BUILD)/tlp
TLP_BIN := $(TLP_BUILD)/Vtb_tlp
TLP_SRC := $(wildcard rtl/tlp/*.sv) $(wildcard rtl/common/*.sv) $(wildcard dv/macros/*) rtl/pkg/sgn_pkg.sv \
	rtl/acq/sgn_acq_pkg.sv rtl/lock/sgn_lock_pkg.sv dv/tlp/tb_tlp.sv dv/tlp/tlp_tb_pkg.sv dv/tlp/tb.f
TLP_CASES := pullin coherent skips backpressure burst realign edge lcnt edge_port random:1 random:2

$(TLP_BIN): $(TLP_SRC)
	$(call vl_build,tlp,dv/tlp/tb.f,tb_tlp)

test-tlp: $(TLP_BIN)
	@passed=0; failed=""; \
	for entry in $(TLP_CASES); do \
	  name=$${entry%%:*}; seed=$(SEED); \
	  if [ "$$name" != "$$entry" ]; then seed=$${entry#*:}; fi; \
	  dir=$(TLP_BUILD)/$$name-$$seed; mkdir -p $$dir; \
	  echo "== tlp case $$name seed $$seed"; \
	  if $(PYTHON) dv/tlp/tlp_cases.py $$name $$seed $$dir/case.txt \
	    && $(TLP_BIN) +verilator+rand+reset+2 +verilator+seed+$$seed \
	      +case=$$dir/case.txt +log=$$dir/tb.log > $$dir/sim.log 2>&1 \
	    && tail -3 $$dir/sim.log \
	    && $(PYTHON) dv/tlp/check_tlp.py $$dir/case.txt $$dir/tb.log; then \
	    passed=$$((passed + 1)); \
	  else tail -5 $$dir/sim.log; failed="$$failed $$name-$$seed"; fi; \
	done; \
	count=$$(echo $$failed | wc -w); \
	if [ -n "$$failed" ]; then echo "tlp: failed cases:$$failed"; fi; \
	echo "$$passed passed, $$count failed"; \
	[ $$count -eq 0 ]

test-tlp_jitter: $(TLP_BIN)
	rm -rf $(TLP_BUILD)/jitter
	mkdir -p $(TLP_BUILD)/jitter
	$(PYTHON) dv/tlp/tlp_cases.py jitter $(SEED) $(TLP_BUILD)/jitter/case.txt
	$(TLP_BIN) $(VL_RUN_FLAGS) +case=$(TLP_BUILD)/jitter/case.txt +log=$(TLP_BUILD)/jitter/tb.log \
		2>&1 | tee $(TLP_BUILD)/jitter/sim.log
	$(PYTHON) dv/tlp/check_jitter.py $(TLP_BUILD)/jitter/case.txt $(TLP_BUILD)/jitter/tb.log
