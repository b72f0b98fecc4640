# Acquisition tests share one testbench build of sgn_acq. Each target
# generates its case, plays it and checks the log against the model.
ACQ_BUILD := $(BUILD)/acq
ACQ_BIN := $(ACQ_BUILD)/Vtb_acq
ACQ_SRC := $(wildcard rtl/pkg/*.sv) $(wildcard rtl/common/*.sv) $(wildcard rtl/acq/*.sv) \
	$(wildcard dv/macros/*) dv/acq/tb_acq.sv dv/acq/tb.f

$(ACQ_BIN): $(ACQ_SRC)
	$(call vl_build,acq,dv/acq/tb.f,tb_acq)

# acq_case,NAME,MAX_CYCLES: the watchdog ends a run that overstays
define acq_case
TESTS += acq_$(1)
test-acq_$(1): $(ACQ_BIN)
	rm -rf $(ACQ_BUILD)/$(1)
	$(PYTHON) dv/acq/acq_cases.py $(1) $(SEED) $(ACQ_BUILD)/$(1)
	rc=0; $(ACQ_BIN) $(VL_RUN_FLAGS) +prog=$(ACQ_BUILD)/$(1)/prog.txt \
	  +words=$(ACQ_BUILD)/$(1)/words.hex +cram=$(ACQ_BUILD)/$(1)/cram.hex \
	  +log=$(ACQ_BUILD)/$(1)/tb.log +max_cycles=$(2) > $(ACQ_BUILD)/$(1)/sim.log 2>&1 || rc=$$$$?; \
	tail -3 $(ACQ_BUILD)/$(1)/sim.log; \
	$(PYTHON) dv/acq/acq_check.py $(ACQ_BUILD)/$(1) || rc=1; \
	exit $$$$rc
endef

$(eval $(call acq_case,surface,3000000))
$(eval $(call acq_case,target,3000000))
$(eval $(call acq_case,jobs,3000000))
$(eval $(call acq_case,detect,4000000))
$(eval $(call acq_case,rules,2000000))

# The model against independent transcriptions, without the design
TESTS += acq_model
test-acq_model:
	mkdir -p $(BUILD)/acq
	$(PYTHON) dv/acq/test_acq_model.py $(SEED) | tee $(BUILD)/acq/model.log
