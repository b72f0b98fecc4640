TESTS += lock_outage lock_false lock_boc lock_recovery

# The four targets share one testbench build. Each runs one test of the
# harness with the settings of lock_settings.py and prints its figures.
LOCK_LOOP_BUILD := $(BUILD)/lock_loop
LOCK_LOOP_BIN := $(LOCK_LOOP_BUILD)/Vtb_lock_loop
LOCK_LOOP_SRC := $(wildcard rtl/lock/*.sv) $(wildcard rtl/tlp/*.sv) $(wildcard rtl/common/*.sv) \
	$(wildcard dv/macros/*) rtl/pkg/sgn_pkg.sv rtl/acq/sgn_acq_pkg.sv dv/tlp/tlp_tb_pkg.sv \
	$(wildcard dv/lock_loop/*.sv) dv/lock_loop/lock_loop_tests.svh dv/lock_loop/tb.f
LOCK_LOOP_SETTINGS := $(LOCK_LOOP_BUILD)/settings.txt

$(LOCK_LOOP_BIN): $(LOCK_LOOP_SRC)
	$(call vl_build,lock_loop,dv/lock_loop/tb.f,tb_lock_loop)

$(LOCK_LOOP_SETTINGS): dv/lock_loop/lock_settings.py dv/tlp/tlp_loops.py dv/model/sgn_tlp.py
	mkdir -p $(LOCK_LOOP_BUILD)
	$(PYTHON) dv/lock_loop/lock_settings.py $@

# lock_loop_run,TEST
define lock_loop_run
test-lock_$(1): $(LOCK_LOOP_BIN) $(LOCK_LOOP_SETTINGS)
	mkdir -p $(LOCK_LOOP_BUILD)/$(1)
	$(LOCK_LOOP_BIN) $(VL_RUN_FLAGS) +test=$(1) +settings=$(LOCK_LOOP_SETTINGS) \
		2>&1 | tee $(LOCK_LOOP_BUILD)/$(1)/sim.log
endef

$(eval $(call lock_loop_run,outage))
$(eval $(call lock_loop_run,false))
$(eval $(call lock_loop_run,boc))
$(eval $(call lock_loop_run,recovery))
