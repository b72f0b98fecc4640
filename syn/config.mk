export PLATFORM = asap7
export DESIGN_NAME = sgn_top
export DESIGN_NICKNAME = sgn_top

# SOURCES
REPO_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))/..)
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(shell sed -e 's|//.*||' $(REPO_ROOT)/rtl/sgn_top.f))
export SDC_FILE = $(REPO_ROOT)/syn/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Adders are left to the generic techmap instead of the platform's full-adder cells.
export ADDER_MAP_FILE :=
# Yosys turns the twiddle case tables into ROMs of up to 4096 x 29 bits before
# mapping them to logic, so the inferred-memory limit is raised to that size.
# Every RAM above 4,096 bits sits behind a wrapper on a macro.
export SYNTH_MEMORY_MAX_BITS = 118784

# MACROS
# Memory macros the RAM wrappers instantiate in this design: the code RAM, the
# acquisition ring, code spectrum, reorder banks, accumulator and largest FFT
# delay lines on fakeram7_2048x39, the middle FFT delay lines on
# fakeram7_256x256, the dump queue banks, the loop state and the smallest
# macro-backed FFT delay line on fakeram7_64x256, the engine context and
# measurement RAMs on fakeregfile_128x64, the engine command RAMs and the
# acquisition request table on fakeregfile_64x64. Every other array fits in
# flops.
SGN_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(SGN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SGN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
