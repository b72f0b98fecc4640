export PLATFORM = asap7
export DESIGN_NAME = sgn_lock_mon
export DESIGN_NICKNAME = sgn_lock_mon

# SOURCES
# The macro models give slang the port lists of the RAM macros, whose bodies
# are blackboxed in favour of their liberty views.
REPO_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))/../..)
SGN_LOCK_FILES = \
	rtl/pkg/sgn_pkg.sv \
	rtl/acq/sgn_acq_pkg.sv \
	rtl/lock/sgn_lock_pkg.sv \
	rtl/common/sgn_ram_sp.sv \
	rtl/common/sgn_ram_2p.sv \
	rtl/common/sgn_fifo.sv \
	rtl/tlp/sgn_tlp_pkg.sv \
	rtl/tlp/sgn_cordic.sv \
	rtl/tlp/sgn_tlp_mul.sv \
	rtl/lock/sgn_lock_mon_pkg.sv \
	rtl/lock/sgn_lock_add.sv \
	rtl/lock/sgn_lock_cn0.sv \
	rtl/lock/sgn_lock_track.sv \
	rtl/lock/sgn_lock_array.sv \
	rtl/lock/sgn_lock_xcorr.sv \
	rtl/lock/sgn_lock_secsync.sv \
	rtl/lock/sgn_lock_mon.sv \
	dv/macros/sgn_fakeram_model.sv \
	dv/macros/sgn_fakeregfile_model.sv \
	dv/macros/fakeram7_64x256.sv \
	dv/macros/fakeregfile_64x64.sv
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(SGN_LOCK_FILES))
export SDC_FILE = $(REPO_ROOT)/syn/lock/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Adders are left to the generic techmap instead of the platform's full-adder cells.
export ADDER_MAP_FILE :=

# MACROS
# The channel state RAM takes three fakeram7_64x256 tiles and the peek,
# pair and secondary sync state RAMs one each. The report queue takes five
# fakeregfile_64x64 tiles and the secondary code RAM three.
SGN_MACROS = fakeram7_64x256 fakeregfile_64x64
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
