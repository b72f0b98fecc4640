# Top-level tests share one testbench build in $(BUILD)/v_top and run it with
# a +test plusarg each. The checker then compares the ring records and events
# against the reference model.
TOP_BUILD := $(BUILD)/v_top
TOP_BIN := $(TOP_BUILD)/Vsgn_top_tb
TOP_SRC := $(wildcard rtl/*/*.sv) rtl/sgn_top.f $(wildcard dv/macros/*) $(wildcard dv/tb/*.sv) \
	$(wildcard dv/top/*.sv) $(wildcard dv/top/*.svh) dv/top/top.f

$(TOP_BIN): $(TOP_SRC)
	$(call vl_build,v_top,dv/top/top.f,sgn_top_tb)

# top_run,NAME,PLUSARGS
define top_run
TESTS += top_$(1)
test-top_$(1): $(TOP_BIN)
	rm -rf $(TOP_BUILD)/$(1)
	mkdir -p $(TOP_BUILD)/$(1)
	$(TOP_BIN) $(VL_RUN_FLAGS) +test=$(1) +out=$(TOP_BUILD)/$(1) $(2) 2>&1 | tee $(TOP_BUILD)/$(1)/sim.log
	$(PYTHON) dv/top/check_top.py $(TOP_BUILD)/$(1)
endef

$(eval $(call top_run,corr,+run_us=5000))
$(eval $(call top_run,overflow,+run_us=3500))
$(eval $(call top_run,gaps,+run_us=5000))
$(eval $(call top_run,slow_clock,+run_us=4000 +slow_ppm=2000))
$(eval $(call top_run,reset_sample,+run_us=3000))
$(eval $(call top_run,reset_proc,+run_us=3500))
$(eval $(call top_run,reset_pulse,+run_us=3500))
$(eval $(call top_run,dma,+run_us=8000))
$(eval $(call top_run,stall,+run_us=3000))
$(eval $(call top_run,stall_index,+run_us=3000 +stall_index_exact))
$(eval $(call top_run,reassign,+run_us=4000))
$(eval $(call top_run,stop,+run_us=5000))
$(eval $(call top_run,cmd_b2b,+run_us=4000))
$(eval $(call top_run,arm_gap,+run_us=3500))
$(eval $(call top_run,overrange,+run_us=4000))
$(eval $(call top_run,dma_commit,+run_us=4000))
$(eval $(call top_run,agc,+run_us=3000))
$(eval $(call top_run,cmd_wait,+run_us=4500))
$(eval $(call top_run,storm,+run_us=5200))
$(eval $(call top_run,code_write,+run_us=5000))
$(eval $(call top_run,agc_gaps,+run_us=2000))

# Loop processor closed around the channels, with measurement records. The
# checker runs the closed-loop model over the logged samples. Each run is
# long enough for the pull-in from FLL through FLL-assisted PLL to PLL.
$(eval $(call top_run,loop_ca,+run_us=28000))
$(eval $(call top_run,loop_l5,+run_us=30000))
$(eval $(call top_run,loop_edge,+run_us=24000))
$(eval $(call top_run,loop_weak,+run_us=30000))
$(eval $(call top_run,loop_meas,+run_us=12000))
$(eval $(call top_run,loop_reassign,+run_us=14000))

# Acquisition engine: records against the model run on the resampled L1
# stream, and the detections against the generator.
$(eval $(call top_run,acq_cold,+run_us=24000))
$(eval $(call top_run,acq_arm,+run_us=30000))
$(eval $(call top_run,acq_queue,+run_us=19000))

# Lock monitor and recovery sequencer with shortened lock settings. The
# checker holds the events and the records of each run to the scenario.
$(eval $(call top_run,lock_outage,+run_us=26000))
$(eval $(call top_run,lock_boc,+run_us=32000))
$(eval $(call top_run,lock_xcorr,+run_us=40000))
$(eval $(call top_run,lock_partner,+run_us=34000))
$(eval $(call top_run,lock_race,+run_us=22000))

# top_long,NAME,PLUSARGS: a top-level run kept out of the default suite
define top_long
.PHONY: test-top_$(1)
test-top_$(1): $(TOP_BIN)
	rm -rf $(TOP_BUILD)/$(1)
	mkdir -p $(TOP_BUILD)/$(1)
	$(TOP_BIN) $(VL_RUN_FLAGS) +test=$(1) +out=$(TOP_BUILD)/$(1) $(2) 2>&1 | tee $(TOP_BUILD)/$(1)/sim.log
	$(PYTHON) dv/top/check_top.py $(TOP_BUILD)/$(1)
endef

# The E1 loop and the E5a pilot loop close every 4 ms, so their phase takes
# 30 ms or more to settle after PLL mode, and each run took 13 minutes on
# the shared machine. They are run by hand, outside the default suite.
$(eval $(call top_long,loop_e1,+run_us=80000))
$(eval $(call top_long,loop_pilot,+run_us=80000))

# The 10 ppm run needs about 8 M samples before the first loss and simulates
# for about half an hour, so it is kept out of the default suite.
.PHONY: test-top_slow_clock_10ppm
test-top_slow_clock_10ppm: $(TOP_BIN)
	rm -rf $(TOP_BUILD)/slow_clock_10ppm
	mkdir -p $(TOP_BUILD)/slow_clock_10ppm
	$(TOP_BIN) $(VL_RUN_FLAGS) +test=slow_clock +out=$(TOP_BUILD)/slow_clock_10ppm +run_us=160000 +slow_ppm=10 2>&1 | tee $(TOP_BUILD)/slow_clock_10ppm/sim.log
	$(PYTHON) dv/top/check_top.py $(TOP_BUILD)/slow_clock_10ppm

# top_self,NAME,PLUSARGS: a top-level run whose testbench makes every check
# itself, so it runs without the model checker
define top_self
TESTS += top_$(1)
test-top_$(1): $(TOP_BIN)
	rm -rf $(TOP_BUILD)/$(1)
	mkdir -p $(TOP_BUILD)/$(1)
	$(TOP_BIN) $(VL_RUN_FLAGS) +test=$(1) +out=$(TOP_BUILD)/$(1) $(2) 2>&1 | tee $(TOP_BUILD)/$(1)/sim.log
endef

# The measurement smoke test checks its records from the indices it
# programmed.
$(eval $(call top_self,meas_smoke,+run_us=5000))

# A lock stall of eight channels without a recovery path raises sixteen
# sequencer events at once.
$(eval $(call top_self,ev_recovery,+run_us=1500))
$(eval $(call top_self,ev_recovery_slow,+run_us=1500))

# Event path under a held writer and under lost dumps. The testbench reads
# the ring and checks every event record, sequence number and counter.
$(eval $(call top_self,ev_seq_hold,+run_us=400))
$(eval $(call top_self,ev_dump_lost,+run_us=800))
$(eval $(call top_self,ev_dump_pair,+run_us=800))
