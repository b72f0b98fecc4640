export PLATFORM = asap7
export DESIGN_NAME = sgn_corr_engine
export DESIGN_NICKNAME = sgn_corr_engine

# SOURCES
REPO_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))/../..)
SGN_ENGINE_FILES = \
	rtl/pkg/sgn_pkg.sv \
	rtl/common/sgn_ram_sp.sv \
	rtl/common/sgn_fifo.sv \
	rtl/corr/sgn_corr_pkg.sv \
	rtl/corr/sgn_corr_cram.sv \
	rtl/corr/sgn_code_gen.sv \
	rtl/corr/sgn_corr_prep.sv \
	rtl/corr/sgn_corr_nco.sv \
	rtl/corr/sgn_corr_accum.sv \
	rtl/corr/sgn_corr_engine.sv
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(SGN_ENGINE_FILES))
export SDC_FILE = $(REPO_ROOT)/syn/engine/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Adders are left to the generic techmap instead of the platform's full-adder cells.
export ADDER_MAP_FILE :=
# The context and command RAMs of one engine are six entries deep and are
# built from flops for this estimate (the context RAM holds about 5 kbit).
export SYNTH_MEMORY_MAX_BITS = 16384

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
