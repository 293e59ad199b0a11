# ============================================================================
# config.mk : OpenROAD flow settings for one module on ASAP7
# ============================================================================
# Read by the flow's Makefile through DESIGN_CONFIG, with MODULE naming the
# module to lay out, PNR_P its size and PNR_PARAMS further parameters as
# name and value pairs.
DITTANY_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM        = asap7
export DESIGN_NAME     = $(MODULE)
export DESIGN_NICKNAME = $(MODULE)

# ---- Sources -------------------------------------------------------------------
# The snapshot RAM is read from its macro wrapper in place of the behavioral
# one, so that synthesis keeps the fakeram macros.
RTL_FILES := $(filter %.v,$(shell cat $(DITTANY_ROOT)/rtl/dt_rx.f))
RTL_FILES := $(filter-out rtl/common/dt_ram_1p.v,$(RTL_FILES))

export VERILOG_FILES        = $(addprefix $(DITTANY_ROOT)/,$(RTL_FILES)) \
                              $(DITTANY_ROOT)/syn/dt_ram_1p_macro.v
export VERILOG_INCLUDE_DIRS = $(DITTANY_ROOT)/rtl/include
export VERILOG_TOP_PARAMS   = P $(PNR_P) $(PNR_PARAMS)
export SDC_FILE             = $(DITTANY_ROOT)/syn/dt_rx.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc -booth
export ADDER_MAP_FILE    :=

# ---- Macros and corners --------------------------------------------------------
export ADDITIONAL_LEFS   = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS   = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export GDS_ALLOW_EMPTY   = fake.*
export MACRO_PLACE_HALO  = 2 2

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Two threads, because the detailed router's memory grows with its threads
# and the machine is shared
export NUM_CORES ?= 2

# Hold repair pads 20 ps, because an input can meet the 50 ps minimum input
# delay directly behind more clock insertion delay than that, and the repair
# without a margin left one such port at WC
export HOLD_SLACK_MARGIN ?= 20

# The platform leaves out every cell below unit drive. The hold buffers
# (HB1xp67 to HB4xp67) are let back in, because an input that feeds a
# register directly meets the 50 ps minimum input delay behind about 200 ps
# of clock insertion delay at WC, and with BUFx2 alone the repair of a wide
# registered input stopped at its buffer limit.
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp2_ASAP7* *xp25_ASAP7* *xp33_ASAP7* \
                                 *xp5_ASAP7* *xp75_ASAP7* AOI31xp67_ASAP7* INVxp67_ASAP7* \
                                 NAND2xp67_ASAP7* NOR2xp67_ASAP7* OAI31xp67_ASAP7* SDF* ICG*

# Timing repair may add more buffers than the flow's limit (syn/pnr_repair.tcl)
export PRE_CTS_TCL          = $(DITTANY_ROOT)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(DITTANY_ROOT)/syn/pnr_repair.tcl

# ---- Floorplan -------------------------------------------------------------------
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60

# The snapshot's five tap buses give 20,562 ports at P = 64. Its die is sized
# for the pins at two tracks apart, not for its cells.
ifeq ($(MODULE),dt_ctl_snap)
  export DIE_AREA  = 0 0 540 540
  export CORE_AREA = 5 5 535 535
endif
