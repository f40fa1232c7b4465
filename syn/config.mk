# DESIGN picks the top: eu_uam_rx for the block, or a unit's module name for layout.
export PLATFORM           = asap7
export DESIGN             ?= eu_uam_rx
export DESIGN_NAME        = $(DESIGN)
export DESIGN_NICKNAME    = $(DESIGN)
export REPO_ROOT          ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# CONFIGURATION
# CFG_SIZE=reduced defines EU_CFG_REDUCED, which gives every module the package's reduced
# configuration.
export CFG_SIZE           ?= full
ifeq ($(CFG_SIZE),reduced)
export VERILOG_DEFINES    = -DEU_CFG_REDUCED
else ifneq ($(CFG_SIZE),full)
$(error CFG_SIZE must be full or reduced, not $(CFG_SIZE))
endif

# SOURCES
# The macro simulation models stay out, so the macros are black boxes from their LEF and Liberty views.
export VERILOG_FILES      = $(shell python3 $(REPO_ROOT)/syn/flist.py $(REPO_ROOT)/rtl/eu_uam_rx.f)
export SDC_FILE           = $(REPO_ROOT)/syn/constraint.sdc

# SYNTHESIS
# SYNTH_ARGS reaches only Yosys' own synth command, so -noabc drops that command's quick ABC pass
# and leaves the flow's ABC pass. The flow's speed script spent 80% of every unit's run time, and the
# floorplan step resizes and rebuffers anyway, so the area script is used. Multipliers are built
# with Booth encoding instead of rows of adders.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc -booth
export ABC_AREA           ?= 1
export ADDER_MAP_FILE     =
export SYNTH_HIERARCHICAL = 1

# Raise the memory limit to the largest constant table (1024x33 FFT twiddle ROM). Only ROMs exceed
# 4,096 bits here, and they map to gates because the platform has no ROM macro.
export SYNTH_MEMORY_MAX_BITS = 33792

# CORNERS
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# One-port RAMs behind eu_ram_sp and the two-port register files behind eu_ram_1r1w.
MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 \
         fakeram7_64x256 fakeram7_64x28 fakeram7_64x25 fakeram7_64x21 \
         fakeram_256x128 fakeram_256x64 fakeram_512x8 fakeram_64x22 fakeram_64x20 fakeram_32x46 \
         fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS    = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS    = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION   ?= 40
# eu_axi_mgr has 4,948 pins on 9,600 cells, so its die is sized by the pins. At 40% its perimeter
# of 225 um held 2,284 pin positions, and 7% gives it about 530 um.
ifeq ($(DESIGN),eu_axi_mgr)
export CORE_UTILIZATION   = 7
endif
export PLACE_DENSITY      ?= 0.55

# HOLD REPAIR
# Hold is repaired to 20 ps of slack instead of 0, because routing parasitics left a fakeregfile
# address pin of eu_ring_wr 2.5 ps short of its hold time at BC after a repair to 0 at CTS.
export HOLD_SLACK_MARGIN  ?= 20

# Recovery and removal checks are switched off until the reset nets are buffered after placement.
export PRE_FLOORPLAN_TCL         = $(REPO_ROOT)/syn/data_pins_only.tcl
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(REPO_ROOT)/syn/data_pins_only.tcl
export PRE_GLOBAL_PLACE_TCL      = $(REPO_ROOT)/syn/data_pins_only.tcl
