# Hickory-AXI: OpenROAD-flow-scripts design configuration on ASAP7.
# Used by `make synth` (smartnic-main, synthesis and static timing before placement) and
# `make pnr` (bringup-min, the whole flow). HK_CFG selects the configuration (bringup_min or
# smartnic_main); HK_ROOT is the repository root. Both are set by the Makefile.
export DESIGN_NAME     = hk_xbar
export DESIGN_NICKNAME = hk_xbar_$(HK_CFG)
export PLATFORM        = asap7

# RTL: the configuration's file list, read by the slang front end. HK_TECH_ASAP7 maps RAMs
# above 4,096 bits to the platform's fakeram macros (rtl/common/tech).
HK_CFG_DEFINE_bringup_min   = HK_CFG_BRINGUP_MIN
HK_CFG_DEFINE_smartnic_main = HK_CFG_SMARTNIC_MAIN
# The technology mappings of the RAM wrappers (rtl/common/tech) are read for this flow only; the
# macros themselves are black boxes from their Liberty views.
export VERILOG_FILES        = $(addprefix $(HK_ROOT)/,$(shell grep -v '^[+-]' $(HK_ROOT)/rtl/hk_rtl.f)) \
                              $(wildcard $(HK_ROOT)/rtl/common/tech/*.v)
export VERILOG_INCLUDE_DIRS = $(HK_ROOT)/rtl/include
export VERILOG_DEFINES      = -D $(HK_CFG_DEFINE_$(HK_CFG)) -D HK_TECH_ASAP7
export SYNTH_HDL_FRONTEND   = slang
# Without -noabc the flow's ABC pass turns adders into slow ripple chains on this platform.
export SYNTH_ARGS           = -noabc
export SDC_FILE             = $(HK_ROOT)/syn/hk_xbar.sdc

# Sign-off corner: slow (WC); the fast corner (BC) for hold. The fake RAM macros have one
# Liberty view (typical), added to both corners.
export CORNER  = WC
export CORNERS = WC BC
HK_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_2048x39 \
            fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(HK_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(HK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE  =
# The fake RAM macros (fakeram7_*, fakeregfile_*) have no GDS view: the final merge leaves them
# empty (the platform's default covers fakeram only).
export GDS_ALLOW_EMPTY = fake(ram|regfile).*

# Floorplan and placement (used by make pnr only).
# Hold is repaired (after clock tree synthesis and global routing) to a slack of 20 ps, not 0:
# the detailed route's parasitics, which that repair does not see, can take a few ps from it.
export HOLD_SLACK_MARGIN = 20
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55
export MACRO_PLACE_HALO = 2 2

# make pnr (syn/hk_pnr.sh): the units that its hierarchical synthesis keeps, one module name per
# word in HK_KEEP_FILE (names contain "$", so they are read by $(shell), which make does not
# expand again).
ifdef HK_KEEP_FILE
export SYNTH_KEEP_MODULES := $(shell cat $(HK_KEEP_FILE))
endif
