export PLATFORM = asap7
export DESIGN_NAME = sgn_recovery_seq
export DESIGN_NICKNAME = sgn_recovery_seq

# SOURCES
# The macro models give slang the port list of the code RAM macro, whose
# body is blackboxed in favour of its liberty view.
REPO_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))/../..)
SGN_RECOVERY_FILES = \
	rtl/pkg/sgn_pkg.sv \
	rtl/acq/sgn_acq_pkg.sv \
	rtl/lock/sgn_lock_pkg.sv \
	rtl/common/sgn_ram_sp.sv \
	rtl/common/sgn_fifo.sv \
	rtl/common/sgn_mul32.sv \
	rtl/lock/sgn_rec_pkg.sv \
	rtl/lock/sgn_rec_intake.sv \
	rtl/lock/sgn_rec_req.sv \
	rtl/lock/sgn_rec_chan.sv \
	rtl/lock/sgn_rec_job.sv \
	rtl/lock/sgn_rec_partner.sv \
	rtl/lock/sgn_recovery_seq.sv \
	dv/macros/sgn_fakeram_model.sv \
	dv/macros/fakeram7_64x256.sv
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(SGN_RECOVERY_FILES))
export SDC_FILE = $(REPO_ROOT)/syn/recovery/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Adders are left to the generic techmap instead of the platform's full-adder cells.
export ADDER_MAP_FILE :=

# MACROS
# The code store of the job stage maps to one fakeram7_64x256 macro.
SGN_MACROS = fakeram7_64x256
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
