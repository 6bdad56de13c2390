# ============================================================================
# config.mk : OpenROAD flow settings for mdt_top and its units
# ============================================================================
export MDT_ROOT       ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export MDT_UNIT       ?= mdt_top
export DESIGN_NAME     = $(MDT_UNIT)
export DESIGN_NICKNAME = $(MDT_UNIT)
export PLATFORM        = ihp-sg13g2

export VERILOG_FILES = $(addprefix $(MDT_ROOT)/,$(shell sed -e 's/\#.*//' $(MDT_ROOT)/rtl/mdt_top.f))
export VERILOG_INCLUDE_DIRS = $(MDT_ROOT)/rtl/include
export SDC_FILE      = $(MDT_ROOT)/syn/mdt_top.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1

# SRAM macros selected by the RAM wrappers
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = $(basename $(notdir $(wildcard $(SRAM_DIR)/lef/RM_IHPSG13_*_bm_bist.lef)))
export ADDITIONAL_LEFS      = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS       = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(wildcard $(SRAM_DIR)/lib/$(m)_slow_*.lib))
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(wildcard $(SRAM_DIR)/lib/$(m)_fast_*.lib))
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(SRAM_MACROS),$(wildcard $(SRAM_DIR)/lib/$(m)_typ_*.lib))

export CORNERS           = slow fast
export HOLD_SLACK_MARGIN = 0.2
export FILL_CELLS        = sg13g2_fill_1 sg13g2_fill_2
export CORE_UTILIZATION  = 35
export PLACE_DENSITY     = 0.55

# The twiddle and pile-up tables are inferred as ROMs and mapped to logic.
# Every RAM above 4,096 bits is already a macro instance by the RAM wrappers.
export SYNTH_MEMORY_MAX_BITS = 32768

# Default multiplier mapping: Booth is 12 % larger and the wrapped operators
# are smaller only at less slack (Synthesis and Timing, section 4).

# ============================================================================
# Layout of one unit (MDT_UNIT), the top itself is not laid out
# ============================================================================
ifneq ($(MDT_UNIT),mdt_top)

export CORE_MARGIN           = 20
export PDN_TCL               = $(MDT_ROOT)/syn/pnr/pdn.tcl
export SETUP_SLACK_MARGIN    = 0.1
export TNS_END_PERCENT       = 100

export MDT_REPAIR_BUFFER_PERCENT = 50
export PRE_CTS_TCL           = $(MDT_ROOT)/syn/pnr/repair.tcl
export PRE_GLOBAL_ROUTE_TCL  = $(MDT_ROOT)/syn/pnr/repair.tcl
export POST_FINAL_REPORT_TCL = $(MDT_ROOT)/syn/pnr/corners.tcl
export FASTROUTE_TCL         = $(MDT_ROOT)/syn/pnr/fastroute.tcl

# Units whose flip-flops drive SRAM data inputs take a larger hold margin:
# the fast macro view needs 0.36 ns of hold at its data inputs against the
# 0.25 ns that the repair after global routing estimates, and the routed
# wires and macro clock pins then used up the 0.2 ns margin (Layout,
# section 6). mdt_wr lost 0.54 ns of hold slack from global routing to the
# finished layout and takes 0.6 ns. mdt_reg met every target with 0.2 ns
# and keeps it.
MDT_PNR_HOLD_MARGIN_mdt_wr        = 0.6
MDT_PNR_HOLD_MARGIN_mdt_hst       = 0.4
MDT_PNR_HOLD_MARGIN_sdf_ffw_bf9   = 0.4
MDT_PNR_HOLD_MARGIN_sdf_ffw_bf10  = 0.4
MDT_PNR_HOLD_MARGIN_sdf_fiv_bf10  = 0.4
MDT_PNR_HOLD_MARGIN_mdt_xsp       = 0.4
ifneq ($(MDT_PNR_HOLD_MARGIN_$(MDT_UNIT)),)
export HOLD_SLACK_MARGIN = $(MDT_PNR_HOLD_MARGIN_$(MDT_UNIT))
endif

# Whole transforms at 256 points; the layout plan runs the blocks below
MDT_PNR_MAX_BINS_mdt_ffw = 256
MDT_PNR_MAX_BINS_mdt_fiv = 256
ifneq ($(MDT_PNR_MAX_BINS_$(MDT_UNIT)),)
export VERILOG_TOP_PARAMS = MAX_BINS $(MDT_PNR_MAX_BINS_$(MDT_UNIT))
endif

endif

# ============================================================================
# Transform blocks laid out in place of mdt_ffw and mdt_fiv
# ============================================================================
# A block names its top module and the parameters of one of its instances
# at 2,048 points, the largest of each kind (Layout, section 5.1). Both
# cores carry the 3-bit job tag, so the side-band is 13 bits wide.
MDT_BLOCK_TOP_sdf_plan        = mdt_sdf_plan
MDT_BLOCK_PARAMS_sdf_plan     = STAGES 11
MDT_BLOCK_TOP_sdf_ffw_ctl     = mdt_ffw_ctl
MDT_BLOCK_PARAMS_sdf_ffw_ctl  = STAGES 11
MDT_BLOCK_TOP_sdf_fiv_ctl     = mdt_fiv_ctl
MDT_BLOCK_PARAMS_sdf_fiv_ctl  = STAGES 11

MDT_BLOCK_TOP_sdf_ffw_bf6     = mdt_sdf_bf
MDT_BLOCK_PARAMS_sdf_ffw_bf6  = STAGE 6 STAGES 11 INVERSE 0 DW 18 SW 13 TAG_W 3
MDT_BLOCK_TOP_sdf_ffw_bf9     = mdt_sdf_bf
MDT_BLOCK_PARAMS_sdf_ffw_bf9  = STAGE 9 STAGES 11 INVERSE 0 DW 18 SW 13 TAG_W 3
MDT_BLOCK_TOP_sdf_ffw_bf10    = mdt_sdf_bf
MDT_BLOCK_PARAMS_sdf_ffw_bf10 = STAGE 10 STAGES 11 INVERSE 0 DW 18 SW 13 TAG_W 3
MDT_BLOCK_TOP_sdf_fiv_bf6     = mdt_sdf_bf
MDT_BLOCK_PARAMS_sdf_fiv_bf6  = STAGE 6 STAGES 11 INVERSE 1 DW 21 SW 13 TAG_W 3
MDT_BLOCK_TOP_sdf_fiv_bf10    = mdt_sdf_bf
MDT_BLOCK_PARAMS_sdf_fiv_bf10 = STAGE 10 STAGES 11 INVERSE 1 DW 21 SW 13 TAG_W 3

MDT_BLOCK_TOP_sdf_ffw_tw3     = mdt_sdf_tw
MDT_BLOCK_PARAMS_sdf_ffw_tw3  = SLOT 3 STAGES 11 INVERSE 0 DW 18 SW 13
MDT_BLOCK_TOP_sdf_ffw_tw4     = mdt_sdf_tw
MDT_BLOCK_PARAMS_sdf_ffw_tw4  = SLOT 4 STAGES 11 INVERSE 0 DW 18 SW 13
MDT_BLOCK_TOP_sdf_fiv_tw3     = mdt_sdf_tw
MDT_BLOCK_PARAMS_sdf_fiv_tw3  = SLOT 3 STAGES 11 INVERSE 1 DW 21 SW 13
MDT_BLOCK_TOP_sdf_fiv_tw4     = mdt_sdf_tw
MDT_BLOCK_PARAMS_sdf_fiv_tw4  = SLOT 4 STAGES 11 INVERSE 1 DW 21 SW 13

# The block name stays the nickname, so every block has its own results
ifneq ($(MDT_BLOCK_TOP_$(MDT_UNIT)),)
export DESIGN_NAME        = $(MDT_BLOCK_TOP_$(MDT_UNIT))
export VERILOG_TOP_PARAMS = $(MDT_BLOCK_PARAMS_$(MDT_UNIT))
endif

# The 64-bit feedback macros are 784 um wide, wider than the square core
# that 35 % utilization gives the forward RAM stages, so these cores are
# twice as wide as they are tall.
MDT_PNR_ASPECT_sdf_ffw_bf9  = 0.5
MDT_PNR_ASPECT_sdf_ffw_bf10 = 0.5
ifneq ($(MDT_PNR_ASPECT_$(MDT_UNIT)),)
export CORE_ASPECT_RATIO = $(MDT_PNR_ASPECT_$(MDT_UNIT))
endif
