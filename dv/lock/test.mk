TESTS += lock_mon lock_model

# The lock monitor cases share one testbench build. Each case is generated,
# replayed and checked against the model; a target fails at the end if any
# case failed, so one failure does not hide the others. lock_model checks
# the expect lines of every case on the model alone, without a simulator.
LOCK_BUILD := $(BUILD)/lock
LOCK_BIN := $(LOCK_BUILD)/Vtb_lock_mon
LOCK_SRC := $(wildcard rtl/lock/*.sv) $(wildcard rtl/tlp/*.sv) $(wildcard rtl/common/*.sv) \
	$(wildcard dv/macros/*) rtl/pkg/sgn_pkg.sv rtl/acq/sgn_acq_pkg.sv dv/lock/tb_lock_mon.sv dv/lock/tb.f
LOCK_CASES := reinit first noise_floor outage bitsync secsync cn0 sidepeak settings stall \
	rep_overflow act_overflow xcorr_same xcorr_genuine xcorr_offset xcorr_lead xcorr_doppler xcorr_wrap \
	resend order saturation random:1 random:2 random:3 random:4

$(LOCK_BIN): $(LOCK_SRC)
	$(call vl_build,lock,dv/lock/tb.f,tb_lock_mon)

# lock_run,CASES
define lock_run
	@passed=0; failed=""; \
	for entry in $(1); do \
	  name=$${entry%%:*}; seed=$(SEED); \
	  if [ "$$name" != "$$entry" ]; then seed=$${entry#*:}; fi; \
	  dir=$(LOCK_BUILD)/$$name-$$seed; mkdir -p $$dir; \
	  echo "== lock case $$name seed $$seed"; \
	  if $(PYTHON) dv/lock/lock_cases.py $$name $$seed $$dir/case.txt \
	    && $(LOCK_BIN) +verilator+rand+reset+2 +verilator+seed+$$seed \
	      +case=$$dir/case.txt +log=$$dir/tb.log > $$dir/sim.log 2>&1 \
	    && tail -1 $$dir/sim.log \
	    && $(PYTHON) dv/lock/check_lock.py $$dir/case.txt $$dir/tb.log > $$dir/check.log; then \
	    tail -1 $$dir/check.log; passed=$$((passed + 1)); \
	  else tail -5 $$dir/sim.log; grep -m 20 FAIL $$dir/check.log || true; \
	    failed="$$failed $$name-$$seed"; fi; \
	done; \
	count=$$(echo $$failed | wc -w); \
	if [ -n "$$failed" ]; then echo "lock: failed cases:$$failed"; fi; \
	echo "$$passed passed, $$count failed"; \
	[ $$count -eq 0 ]
endef

test-lock_mon: $(LOCK_BIN)
	$(call lock_run,$(LOCK_CASES))

# Not a test: how many single-rule changes of the model the logs of the last
# make test-lock_mon notice.
.PHONY: lock_model_mutants
lock_model_mutants:
	$(PYTHON) dv/lock/model_mutants.py $(LOCK_BUILD)

test-lock_model:
	@mkdir -p $(LOCK_BUILD)/model
	@passed=0; failed=""; \
	for entry in $(LOCK_CASES); do \
	  name=$${entry%%:*}; seed=$(SEED); \
	  if [ "$$name" != "$$entry" ]; then seed=$${entry#*:}; fi; \
	  file=$(LOCK_BUILD)/model/$$name-$$seed.txt; \
	  if $(PYTHON) dv/lock/lock_cases.py $$name $$seed $$file \
	    && $(PYTHON) dv/lock/check_lock.py --model $$file > $$file.log; then \
	    echo "$$name-$$seed: $$(tail -1 $$file.log)"; passed=$$((passed + 1)); \
	  else grep FAIL $$file.log || tail -5 $$file.log; failed="$$failed $$name-$$seed"; fi; \
	done; \
	count=$$(echo $$failed | wc -w); \
	if [ -n "$$failed" ]; then echo "lock_model: failed cases:$$failed"; fi; \
	echo "$$passed passed, $$count failed"; \
	[ $$count -eq 0 ]
