export PLATFORM = asap7
export DESIGN_NAME = sgn_acq
export DESIGN_NICKNAME = sgn_acq

# SOURCES
# The macro models give slang the port lists of the RAM macros, whose bodies
# are blackboxed in favour of their liberty views.
REPO_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))/../..)
SGN_ACQ_FILES = \
	rtl/pkg/sgn_pkg.sv \
	rtl/acq/sgn_acq_pkg.sv \
	rtl/common/sgn_ram_sp.sv \
	rtl/common/sgn_ram_2p.sv \
	rtl/common/sgn_fifo.sv \
	rtl/common/sgn_mul32.sv \
	rtl/acq/sgn_acq_resampler.sv \
	rtl/acq/sgn_acq_capture.sv \
	rtl/acq/sgn_acq_codegen.sv \
	rtl/acq/sgn_fft_twiddle.sv \
	rtl/acq/sgn_fft_delay.sv \
	rtl/acq/sgn_fft_stage.sv \
	rtl/acq/sgn_fft_r22.sv \
	rtl/acq/sgn_acq_sched.sv \
	rtl/acq/sgn_acq_xcorr.sv \
	rtl/acq/sgn_acq_accum.sv \
	rtl/acq/sgn_acq_peak.sv \
	rtl/acq/sgn_acq_queue.sv \
	rtl/acq/sgn_acq_arm.sv \
	rtl/acq/sgn_acq_ctrl.sv \
	rtl/acq/sgn_acq.sv \
	dv/macros/sgn_fakeram_model.sv \
	dv/macros/sgn_fakeregfile_model.sv \
	dv/macros/fakeram7_2048x39.sv \
	dv/macros/fakeram7_256x256.sv \
	dv/macros/fakeram7_64x256.sv \
	dv/macros/fakeregfile_64x64.sv
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(SGN_ACQ_FILES))
export SDC_FILE = $(REPO_ROOT)/syn/acq/constraint.sdc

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
# The capture ring, code spectrum, reorder banks, accumulator and the three
# longest FFT delay lines sit on fakeram7_2048x39 tiles, the next three delay
# lines on fakeram7_256x256, the shortest macro-backed one on
# fakeram7_64x256, and the request table on fakeregfile_64x64.
SGN_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64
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
