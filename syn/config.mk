export PLATFORM = asap7

# DESIGN
# SGN_UNIT names what to build: sgn_top for the whole block, or a unit for
# the unit layouts of make pnr and the unit timing targets. A unit is a
# module name, or sgn_fft_stage_N for the FFT stage of block length 2^N.
SGN_UNIT ?= sgn_top
export DESIGN_NICKNAME = $(SGN_UNIT)
ifneq ($(filter sgn_fft_stage_%,$(SGN_UNIT)),)
SGN_FFT_LOG2 = $(patsubst sgn_fft_stage_%,%,$(SGN_UNIT))
export DESIGN_NAME = sgn_fft_stage
export VERILOG_TOP_PARAMS = LOG2_L $(SGN_FFT_LOG2) BYPASS_EN $(if $(filter 14,$(SGN_FFT_LOG2)),1,0)
else
export DESIGN_NAME = $(SGN_UNIT)
endif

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
SGN_MACRO_LIBS = $(foreach macro,$(SGN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export ADDITIONAL_LIBS = $(SGN_MACRO_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# HARD MACROS
# In make pnr, a parent unit is laid out with the units of its SGN_BLOCKS
# list as hard macros, each from the abstract of its own layout in the make
# pnr build folder SGN_PNR_BUILD. Synthesis keeps them as black boxes
# because their slow-corner models are among the liberty files it reads.
SGN_BLOCKS_sgn_lock_mon = sgn_lock_xcorr sgn_lock_array sgn_lock_track sgn_lock_cn0 sgn_lock_secsync sgn_tlp_mul
SGN_BLOCKS_sgn_corr_array = sgn_code_ram sgn_corr_engine
SGN_BLOCKS = $(if $(filter 1,$(SGN_PNR)),$(SGN_BLOCKS_$(SGN_UNIT)))
ifneq ($(SGN_BLOCKS),)
ifeq ($(SGN_PNR_BUILD),)
$(error SGN_PNR_BUILD must name the make pnr build folder that holds the layouts of $(SGN_BLOCKS))
endif
sgn_block_results = $(SGN_PNR_BUILD)/$(1)/orfs/results/$(PLATFORM)/$(1)/base
export ADDITIONAL_LEFS += $(foreach block,$(SGN_BLOCKS),$(call sgn_block_results,$(block))/$(block).lef)
SGN_BLOCK_WC_LIBS = $(foreach block,$(SGN_BLOCKS),$(call sgn_block_results,$(block))/$(block)_WC.lib)
SGN_BLOCK_BC_LIBS = $(foreach block,$(SGN_BLOCKS),$(call sgn_block_results,$(block))/$(block)_BC.lib)
export ADDITIONAL_LIBS += $(SGN_BLOCK_WC_LIBS)
export ADDITIONAL_GDS = $(foreach block,$(SGN_BLOCKS),$(call sgn_block_results,$(block))/6_final.gds)
export PDN_TCL = $(REPO_ROOT)/syn/pdn_blocks.tcl
endif

# A block routes on M6 at most. Its abstract covers every layer it has a shape
# on, and the parent's M7 stripes must cross it to reach its M6 power pins.
SGN_ALL_BLOCKS = $(foreach list,$(filter SGN_BLOCKS_%,$(.VARIABLES)),$($(list)))
ifeq ($(SGN_PNR),1)
ifneq ($(filter $(SGN_UNIT),$(SGN_ALL_BLOCKS)),)
export MAX_ROUTING_LAYER = M6
endif
endif

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(SGN_MACRO_LIBS) $(SGN_BLOCK_WC_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(SGN_MACRO_LIBS) $(SGN_BLOCK_BC_LIBS)

# SIGN-OFF
# The finish stage reports the slack of each corner and any untimed logic for
# syn/signoff_check.py.
export POST_FINAL_REPORT_TCL = $(REPO_ROOT)/syn/signoff_report.tcl

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55

# TIMING REPAIR
# Hold is repaired to a 30 ps margin after clock tree synthesis and global
# routing, because the detailed routes add enough delay difference to turn a
# path repaired to zero slightly negative. Every output must hold 136 ps
# after the clock against its -0.05 period minimum output delay.
export HOLD_SLACK_MARGIN = 30

# The platform keeps every cell of half or third drive out of use, which
# takes its hold buffers (HB1xp67 to HB4xp67) with it. They are let back in
# after synthesis, because every output needs about 100 ps of hold delay and one BUFx2 gives
# only a tenth of that at the fast corner. The rest of the list is the
# platform's.
SGN_WEAK_CELLS = A2O1A1Ixp33 A2O1A1O1Ixp25 AOI211xp5 AOI21xp33 AOI21xp5 AOI221xp5 \
	AOI222xp33 AOI22xp33 AOI22xp5 AOI311xp33 AOI31xp33 AOI31xp67 AOI321xp33 \
	AOI322xp5 AOI32xp33 AOI331xp33 AOI332xp33 AOI333xp33 AOI33xp33 HAxp5 \
	INVxp33 INVxp67 MAJIxp5 NAND2x1p5 NAND2xp33 NAND2xp5 NAND2xp67 NAND3xp33 \
	NAND4xp25 NAND4xp75 NAND5xp2 NOR2x1p5 NOR2xp33 NOR2xp67 NOR3xp33 NOR4xp25 \
	NOR4xp75 NOR5xp2 O2A1O1Ixp33 O2A1O1Ixp5 OAI211xp5 OAI21xp33 OAI21xp5 \
	OAI221xp5 OAI222xp33 OAI22xp33 OAI22xp5 OAI311xp33 OAI31xp33 OAI31xp67 \
	OAI321xp33 OAI322xp33 OAI32xp33 OAI331xp33 OAI332xp33 OAI333xp33 OAI33xp33 \
	XNOR2xp5 XOR2xp5
override export DONT_USE_CELLS = $(addsuffix _ASAP7*,$(SGN_WEAK_CELLS)) SDF* ICG*

# Synthesis keeps the hold buffers out, because it would otherwise take them
# as slow fan-out buffers on timing paths.
do-yosys-canonicalize do-yosys: override DONT_USE_CELLS += HB1xp67_ASAP7* HB2xp67_ASAP7* HB3xp67_ASAP7* HB4xp67_ASAP7*

# UNIT LAYOUTS
# A unit whose area is mostly tall memory macros (sgn_code_ram) gets a lower
# utilization, so that its core is taller than a fakeram7_2048x39 column.
# Units with more ports than a die sized from their cells has pin slots on its
# edge (about ten per micrometre) get a lower utilization too. The 25 % of
# sgn_lock_xcorr comes from a trial layout and has not been tried against 40 %.
SGN_UTILIZATION_sgn_code_ram = 20
SGN_UTILIZATION_sgn_regs = 12
SGN_UTILIZATION_sgn_dump_collect = 15
SGN_UTILIZATION_sgn_lock_xcorr = 25
ifneq ($(SGN_UTILIZATION_$(SGN_UNIT)),)
export CORE_UTILIZATION = $(SGN_UTILIZATION_$(SGN_UNIT))
endif

# The smallest unit gets a fixed die, because its outputs need hold buffers
# and pins that a die sized from its few cells cannot hold.
ifeq ($(SGN_UNIT),sgn_fe_capture)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 30 30
export CORE_AREA = 2 2 28 28
endif

# In make pnr (SGN_PNR = 1), the loop processor and the recovery sequencer
# are laid out with one engine of six channels. Their channel registers take
# most of their area, and at sixty channels each is far above the 40,000
# cells at which a unit is laid out at reduced size. Their datapaths keep
# their full width. The timing targets and make synth build every unit at
# full size.
SGN_REDUCED_UNITS = sgn_tlp sgn_recovery_seq
ifeq ($(SGN_PNR),1)
ifneq ($(filter $(SGN_UNIT),$(SGN_REDUCED_UNITS)),)
export VERILOG_DEFINES = -D SGN_LAYOUT_ENGINES=1
endif
endif
