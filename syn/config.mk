# Design configuration of ebt_nic for the stock OpenROAD flow on ASAP7.
# Used by syn/Makefile.inc: make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk ...
# EBT_CFG selects the configuration: compact (Single-25G Compact, CfgSel=1, the layout
# configuration) or dual (Dual-100G Server, CfgSel=0). EBT_UNIT, when set, names one unit
# (ebt_<unit>, for example txdma) synthesized alone as the top with the configuration's
# parameter set; a per-port unit is taken once, as port 0.

EBT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
EBT_CFG ?= compact
EBT_UNIT ?=

export PLATFORM    = asap7
ifeq ($(EBT_UNIT),)
  export DESIGN_NAME = ebt_nic
else
  export DESIGN_NAME = ebt_$(EBT_UNIT)
endif
export DESIGN_NICKNAME = $(DESIGN_NAME)_$(EBT_CFG)

# RTL: the design list without checkers and bind files, with the behavioural RAM models
# replaced by the macro mapping of syn/ram_asap7.f.
EBT_RTL := $(shell cd $(EBT_ROOT) && python3 syn/flist.py rtl/ebt_nic.f --no-sva | \
  grep -v -e '^[-+]' -e '^rtl/common/ebt_ram_1rw.sv$$' -e '^rtl/common/ebt_ram_1r1w.sv$$' \
  -e '^rtl/common/ebt_ram_1r1w_2c.sv$$')
EBT_RAM := $(shell cd $(EBT_ROOT) && grep -v '^ *$$' syn/ram_asap7.f)
export VERILOG_FILES = $(addprefix $(EBT_ROOT)/,$(EBT_RAM) $(EBT_RTL))

export SYNTH_HDL_FRONTEND = slang
# The flow maps the netlist to cells once at the end; without -noabc Yosys maps adders to
# slow ripple chains first.
export SYNTH_ARGS = -noabc
# No adder map: the flow's full-adder mapping is left out (the tool notes' setting).
export ADDER_MAP_FILE =
ifeq ($(EBT_UNIT),)
  ifeq ($(EBT_CFG),dual)
    export VERILOG_TOP_PARAMS = CfgSel 0
  else
    export VERILOG_TOP_PARAMS = CfgSel 1
  endif
else
  ifeq ($(EBT_CFG),dual)
    export VERILOG_TOP_PARAMS = Cfg ebt_cfg_pkg::CFG_DUAL
  else
    export VERILOG_TOP_PARAMS = Cfg ebt_cfg_pkg::CFG_COMPACT
  endif
endif

export SDC_FILE = $(EBT_ROOT)/syn/ebt_nic.sdc
# Period Yosys's cell mapper aims at: the core clock (the SDC sets periods by variables).
export ABC_CLOCK_PERIOD_IN_PS = 2000

# Macros the RAM mapping instantiates in this configuration (see doc/implementation.rst;
# a missing one is an unknown module at synthesis). Dual lists every macro of the kit.
ifeq ($(EBT_CFG),dual)
  EBT_MACROS ?= fakeram7_128x64 fakeram7_256x256 fakeram7_64x25 fakeram7_64x28 \
    fakeram7_256x32 fakeram7_256x34 fakeram7_2048x39 fakeram7_64x256 fakeram_256x128 \
    fakeram_256x64 fakeram_32x46 fakeram_512x8 fakeram_64x20 fakeram_64x22 \
    fakeram7_64x21 fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
else
  EBT_MACROS ?= fakeram7_128x64 fakeram7_256x256 fakeram7_64x25 fakeram_32x46 fakeram_64x20 \
    fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
endif
export ADDITIONAL_LEFS = $(foreach m,$(EBT_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(EBT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
# The macros are abstracts without layout (one regular expression, matched from the name's start).
export GDS_ALLOW_EMPTY = (fakeram|fakeregfile).*

# Timing corners: slow (WC) for setup, fast (BC) for hold; the macros have one Liberty view.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement (pnr only).
# 2 um of keep-out around each macro for its pin escape and power straps; the halo the RAM
# mapping's area cost counts.
export MACRO_PLACE_HALO = 2 2
# Core area from the cell area: 35% leaves room for the buffers and resizing of timing and
# hold repair and for routing on M2 to M7 (the kit routes no signal on M1). Not tuned: the
# first layouts' value, kept while their routes show no global-route overflow.
export CORE_UTILIZATION = 35
# Target density of global placement, above the core utilisation (the placer needs that)
# with room for the cells repair adds; below the platform's 0.60. Not tuned either.
export PLACE_DENSITY = 0.55
# Left at the flow's defaults: HOLD_SLACK_MARGIN and SETUP_SLACK_MARGIN 0 (repair to zero
# slack, no over- or under-fix), TNS_END_PERCENT 100 (every violating endpoint repaired),
# incremental repair after global route and the timing repair of clock tree synthesis on.

# Yosys's cell mapper stalls with a long TMPDIR.
export TMPDIR = /tmp
