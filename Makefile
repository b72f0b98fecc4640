SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
IVERILOG ?= iverilog
VVP ?= vvp
PYTHON ?= python3
SEED ?= 1
TEST_JOBS ?= 6
RTL_F := rtl/sgn_top.f
MACROS_F := dv/macros/macros.f
LINT_WAIVERS := rtl/lint_waivers.vlt
KNOWN_ISSUES := doc/known_issues.rst

# Testbench build: random initial state, assertions on, warnings reported.
VL_TB_FLAGS := --binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -O2 -CFLAGS -O1
VL_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(SEED)

# vl_build,NAME,FILELIST,TOP
define vl_build
	mkdir -p $(BUILD)/$(1)
	$(VERILATOR) $(VL_TB_FLAGS) -f $(2) --top-module $(3) -Mdir $(BUILD)/$(1) -o V$(3) > $(BUILD)/$(1)/build.log 2>&1 || { tail -40 $(BUILD)/$(1)/build.log; exit 1; }
endef

TESTS :=
include $(sort $(wildcard dv/*/test.mk))

.PHONY: all test lint elab mutants synth gls timing pnr timing-engine timing-tlp timing-acq timing-lock timing-recovery $(addprefix test-,$(TESTS)) $(addprefix result-,$(TESTS))
all: lint elab test

# LINT
# A cast to a width parameter is useless only for the parameter values that
# happen to match, so slang's useless-cast rule stays off.
SLANG_FLAGS := -Wextra -Wno-useless-cast -Werror

lint:
	mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall --top-module sgn_top $(LINT_WAIVERS) -f $(RTL_F) -f $(MACROS_F) \
		> $(BUILD)/lint/verilator.log 2>&1 || { cat $(BUILD)/lint/verilator.log; echo "lint: verilator failed"; exit 1; }
	$(SLANG) -f $(RTL_F) -f $(MACROS_F) --top sgn_top $(SLANG_FLAGS) \
		> $(BUILD)/lint/slang.log 2>&1 || { cat $(BUILD)/lint/slang.log; echo "lint: slang failed"; exit 1; }
	@echo "lint: verilator -Wall and slang clean on $(RTL_F) with the macro models"

# ELABORATION
elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys > /dev/null 2>&1 \
		|| { grep -iE -A8 "error|warning" $(BUILD)/elab/yosys.log | head -80; echo "elab: failed, see $(BUILD)/elab/yosys.log"; exit 1; }
	@echo "elab: no latch, logic loop, undriven or multiply driven net in sgn_top"

# TESTS
# Prerequisites of test targets (a testbench build that several tests share)
# are made once, alongside the tests that have none. The tests that depend on
# them run after, so no two sub-makes build the same thing at once. Every
# test leaves a log and an exit code in $(BUILD)/results. A test counts as
# passed only if it exits 0 and prints "N passed, 0 failed" with N above zero
# and no such line with failures.
#
# The tests excused as known issues are those named in the make target column
# (the third field of each row) of the known-issues table. A row without
# exactly three fields stops make test, because its target column is unknown.
KNOWN_TABLE_AWK := function check() { if (n && n != 3) print "line:" row; n = 0 }; \
	/^\.\. list-table::/ { check(); t = 1; next }; t && /^[^ ]/ { check(); t = 0 }; \
	t && /^ *\* -( |$$)/ { check(); n = 1; row = NR; f = substr($$0, 1, index($$0, "*") - 1) "  -"; next }; \
	t && n && (index($$0, f " ") == 1 || $$0 == f) { n++ }; \
	t && n == 3 { s = $$0; while (match(s, /``(make )?test-[A-Za-z0-9_.-]+``/)) { \
	  x = substr(s, RSTART, RLENGTH); gsub(/`|make /, "", x); print x; s = substr(s, RSTART + RLENGTH) } }; \
	END { check() }
KNOWN_TESTS = $(foreach item,$(shell awk '$(KNOWN_TABLE_AWK)' $(KNOWN_ISSUES) | sort -u), \
	$(if $(filter test-%,$(item)),$(item),$(error $(KNOWN_ISSUES) $(item): row without three fields)))

$(addprefix result-,$(TESTS)): result-%:
	@rc=0; $(MAKE) --no-print-directory test-$* > $(BUILD)/results/$*.log 2>&1 || rc=$$?; \
	if [ $$rc -eq 0 ]; then \
	  grep -Eq '^[0-9]+ passed, [1-9][0-9]* failed' $(BUILD)/results/$*.log && rc=97; \
	  grep -Eq '^[1-9][0-9]* passed, 0 failed' $(BUILD)/results/$*.log || rc=98; \
	fi; \
	echo $$rc > $(BUILD)/results/$*.rc; \
	if [ $$rc -eq 0 ]; then echo "test-$*: passed"; else echo "test-$*: failed (exit $$rc, $(BUILD)/results/$*.log)"; fi

test:
	@test -f $(KNOWN_ISSUES) || { echo "test: $(KNOWN_ISSUES) is missing"; exit 1; }
	@test -n "$(strip $(TESTS))" || { echo "test: no test is registered"; echo "0 passed, 1 failed"; exit 1; }
	@rm -rf $(BUILD)/results && mkdir -p $(BUILD)/results
	@db=$$($(MAKE) -pq --no-print-directory $(addprefix test-,$(TESTS)) 2> /dev/null \
	  | grep -E '^test-[A-Za-z0-9_.-]+:[^=]*[^[:space:]=][[:space:]]*$$' \
	  | awk -F: -v list=" $(TESTS) " 'index(list, " " substr($$1, 6) " ")' | sort -u || true); \
	dependent=$$(printf '%s\n' "$$db" | sed -nE 's/^test-([A-Za-z0-9_.-]+):.*/\1/p'); \
	shared=$$(printf '%s\n' "$$db" | sed -E 's/^[^:]*://' | tr ' ' '\n' | grep -v '^|$$' | sort -u | grep . || true); \
	independent=""; \
	for name in $(TESTS); do printf '%s\n' $$dependent | grep -qx "$$name" || independent="$$independent result-$$name"; done; \
	if [ -n "$$shared" ]; then \
	  ( rc=0; $(MAKE) --no-print-directory -k -j$(TEST_JOBS) $$shared > $(BUILD)/results/shared.log 2>&1 || rc=$$?; \
	    echo $$rc > $(BUILD)/results/shared.rc ) & \
	fi; \
	[ -z "$$independent" ] || $(MAKE) --no-print-directory -j$(TEST_JOBS) $$independent; \
	wait; \
	jobs=$(TEST_JOBS); \
	if [ -n "$$shared" ] && [ "$$(cat $(BUILD)/results/shared.rc)" != 0 ]; then \
	  echo "test: shared prerequisites failed to build, see $(BUILD)/results/shared.log"; jobs=1; \
	fi; \
	[ -z "$$dependent" ] || $(MAKE) --no-print-directory -j$$jobs $$(printf ' result-%s' $$dependent)
	@passed=0; failed=0; known=""; fixed=""; \
	for name in $(TESTS); do \
	  rc=$$(cat $(BUILD)/results/$$name.rc 2>/dev/null || echo 96); \
	  listed=no; for item in $(KNOWN_TESTS); do [ "$$item" = "test-$$name" ] && listed=yes; done; \
	  if [ "$$rc" = 0 ]; then passed=$$((passed + 1)); [ $$listed = yes ] && fixed="$$fixed test-$$name"; \
	  elif [ $$listed = yes ]; then known="$$known test-$$name"; \
	  else failed=$$((failed + 1)); fi; \
	done; \
	[ -z "$$fixed" ] || echo "listed as known issues but passed:$$fixed"; \
	[ -z "$$known" ] || echo "known issues (failed, not counted below):$$known"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# MUTANTS
mutants:
	bash dv/mutants/run.sh

# SYNTHESIS AND LAYOUT (ASAP7, not part of CI)
ORFS_MAKE = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(abspath $(BUILD))/orfs REPO_ROOT=$(CURDIR)

# One engine alone at the slow corner, synthesis or placement (STAGE=place).
STAGE ?= synth
timing-engine:
	bash syn/unit_timing.sh sgn_corr_engine $(BUILD)/timing_engine $(STAGE)

# The loop processor alone at the slow corner, the same way.
timing-tlp:
	bash syn/unit_timing.sh sgn_tlp $(BUILD)/timing_tlp $(STAGE)

# The acquisition engine alone at the slow corner after synthesis. Its
# placement (STAGE=place) does not complete, see the known issues.
timing-acq:
	bash syn/unit_timing.sh sgn_acq $(BUILD)/timing_acq $(STAGE)

# The lock monitor alone at the slow corner, the same way.
timing-lock:
	bash syn/unit_timing.sh sgn_lock_mon $(BUILD)/timing_lock $(STAGE)

# The recovery sequencer alone at the slow corner, the same way.
timing-recovery:
	bash syn/unit_timing.sh sgn_recovery_seq $(BUILD)/timing_recovery $(STAGE)

synth:
	test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	$(ORFS_MAKE) synth
	bash syn/synth_report.sh $(abspath $(BUILD))/orfs/reports/asap7/sgn_top/base/synth_stat.txt

# The netlist of make synth in Icarus from an unknown state, replaying the
# ports of one top-level test run on the RTL. GLS_NETLIST replaces the netlist
# and a nonzero GLS_CYCLES stops the replay after that many processing cycles.
GLS_TEST ?= ev_seq_hold
GLS_RUN_US ?= 400
GLS_CYCLES ?= 0
GLS_NETLIST ?= $(BUILD)/orfs/results/asap7/sgn_top/base/1_2_yosys.v
gls: $(TOP_BIN)
	bash dv/gls/run.sh $(BUILD) $(TOP_BIN) $(GLS_TEST) $(GLS_RUN_US) $(SEED) $(GLS_NETLIST) $(GLS_CYCLES)

# The whole block after make synth, at the slow corner on data pins.
timing:
	bash syn/timing.sh $(BUILD)

# Unit by unit layout of the block, each unit alone from syn/config.mk and
# syn/constraint.sdc, PNR_JOBS at a time. The loop processor and the recovery
# sequencer are laid out at reduced size, see syn/config.mk. One unit runs at
# a time by default, because the detailed router of a unit of 20,000 to
# 45,000 cells took 12 to 16 GB, and two of them at once ran out of memory.
PNR_UNITS ?= \
	sgn_fe_capture sgn_cdc_fifo sgn_sample_cond sgn_block_seq \
	sgn_cmd_arbiter sgn_corr_engine sgn_code_ram sgn_corr_array sgn_dump_collect \
	sgn_tlp \
	sgn_acq_capture sgn_acq_resampler sgn_acq_codegen \
	sgn_fft_stage_14 sgn_fft_stage_12 sgn_fft_stage_10 sgn_fft_stage_8 \
	sgn_fft_stage_6 sgn_fft_stage_4 sgn_fft_stage_2 \
	sgn_acq_xcorr sgn_acq_accum sgn_acq_peak sgn_acq_ctrl \
	sgn_lock_xcorr sgn_lock_array sgn_lock_track sgn_lock_cn0 sgn_lock_secsync \
	sgn_tlp_mul sgn_lock_mon \
	sgn_recovery_seq \
	sgn_regs sgn_meas_latch sgn_rec_writer
PNR_JOBS ?= 1
pnr:
	bash syn/pnr.sh $(BUILD)/pnr $(PNR_JOBS) $(PNR_UNITS)
