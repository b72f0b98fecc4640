SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= build
VERILATOR ?= verilator
PYTHON ?= python3
SEED ?= 1
RTL_F := rtl/sgn_top.f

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

.PHONY: all test lint elab $(addprefix test-,$(TESTS))
all: lint elab test

test: $(addprefix test-,$(TESTS))
