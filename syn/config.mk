# ============================================================================
# config.mk: OpenROAD flow settings for the demodulator on ASAP7
# ============================================================================

SAL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Expands a source list, following nested -f lists
sal_sources = $(if $(1),$(foreach entry,$(shell sed -e 's://.*::' -e 's:^-f *:@:' $(SAL_ROOT)/$(1)),$(if \
  $(filter @%,$(entry)),$(call sal_sources,$(entry:@%=%)),$(SAL_ROOT)/$(entry))))

# ============================================================================
# Design
# ============================================================================
# SAL_UNIT names the module laid out, the whole block or one of its units.
SAL_UNIT ?= sal_demod

export PLATFORM    = asap7
export DESIGN_NAME = $(SAL_UNIT)

# The register-file macros are black boxes here, so their simulation models
# stay out of the source list.
export VERILOG_FILES   := $(call sal_sources,rtl/sal_demod.f)
export VERILOG_DEFINES  = -DSAL_ASAP7
export SDC_FILE         = $(SAL_ROOT)/syn/constraint.sdc

# ============================================================================
# Reduced sizes
# ============================================================================
# A unit too large for this machine is laid out from the same RTL with other
# values of its size parameters. The equalizer keeps its three rows and pipeline
# with two lanes per row, six taps in all, which synthesizes to 28,439 cells
# against 211,083 at full size. Three lanes come to 42,203 cells, past the
# 40,000 above which a unit is laid out reduced. SAL_PARAMS= on the command
# line gives the full size.
SAL_PARAMS_sal_equalizer = NUM_TAPS 6 ROW_TAPS 2

# The front end is laid out for four of its sixteen channels. Its pass
# pipeline is shared by every channel and keeps its full size of about 27,800
# cells, while each channel adds about 2,400 cells of state, T/2 FIFO and
# selection, so eight channels would come to about 47,200 against 66,739 at
# full size. Four channels come to 37,483 cells after layout.
SAL_PARAMS_sal_frontend = NUM_FE_CHANNELS 4

SAL_PARAMS ?= $(SAL_PARAMS_$(SAL_UNIT))

export VERILOG_TOP_PARAMS = $(SAL_PARAMS)

# A reduced unit gets its own flow variant, named after its parameters,
# because the flow does not rebuild a netlist when only parameters change.
sal_space := $(subst ,, )
ifneq ($(strip $(SAL_PARAMS)),)
export FLOW_VARIANT = $(subst $(sal_space),_,$(strip $(SAL_PARAMS)))
endif

# ============================================================================
# Synthesis
# ============================================================================
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# An empty adder map leaves full adders to abc instead of the ASAP7 adder
# cells.
export ADDER_MAP_FILE =

# Yosys's abc hangs with a long TMPDIR.
export TMPDIR = /tmp

# ============================================================================
# Register-file macros
# ============================================================================
MACROS = fakeregfile_128x64 fakeregfile_64x64

export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# ============================================================================
# Corners
# ============================================================================
# The macros have one library, used at both corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan
# ============================================================================
# A unit gets a square die whose side is set by its pins or by its cells,
# whichever needs more. Pins are placed on M4 and M5 two tracks (96 nm) apart,
# so a side of S holds about 40 S pins, and each side leaves a third of the
# slots free. Units with more cells are sized for about 50% utilization,
# register-file macros included. The block is sized from its cell area. A
# reduced unit is looked up by its flow variant and otherwise gets the
# utilization below.
SAL_DIE_SIDE_sal_scheduler      = 72
SAL_DIE_SIDE_sal_egress         = 72
SAL_DIE_SIDE_sal_ingress        = 100
SAL_DIE_SIDE_sal_context        = 130
SAL_DIE_SIDE_sal_frontend       = 140
SAL_DIE_SIDE_sal_control        = 128
SAL_DIE_SIDE_sal_carrier        = 180
SAL_DIE_SIDE_sal_equalizer      = 245
SAL_DIE_SIDE_sal_freq_search    = 120

# The control has no size parameters, so it is laid out at full size (59,586
# cells after synthesis) although that is past the 40,000 of a reduced unit.
# The carrier synthesizes to 115,760 cells and has no size parameters either,
# so its largest sub-modules are laid out one at a time at full size. The
# lock detector's side is set by its 1,548 pins, of which 1,138 carry the
# channel state in and out.
SAL_DIE_SIDE_sal_phasor         = 42
SAL_DIE_SIDE_sal_detector       = 58
SAL_DIE_SIDE_sal_lock_detector  = 59
SAL_DIE_SIDE_sal_search_capture = 63
SAL_DIE_SIDE_sal_stop_and_go    = 66
SAL_DIE_SIDE_sal_trial_slicer   = 83

SAL_DIE_SIDE_sal_equalizer_NUM_TAPS_6_ROW_TAPS_2 = 88

# The reduced front end keeps all 2,041 pins, which need a side of only 77,
# so its side is set by its estimated cells.
SAL_DIE_SIDE_sal_frontend_NUM_FE_CHANNELS_4 = 105

SAL_DIE_SIDE := $(SAL_DIE_SIDE_$(SAL_UNIT)$(if $(SAL_PARAMS),_$(FLOW_VARIANT)))
SAL_CORE_GAP := 1.08

ifeq ($(SAL_DIE_SIDE),)
export CORE_UTILIZATION = 40
else
export DIE_AREA  = 0 0 $(SAL_DIE_SIDE) $(SAL_DIE_SIDE)
SAL_CORE_END := $(shell awk 'BEGIN { print $(SAL_DIE_SIDE) - $(SAL_CORE_GAP) }')
export CORE_AREA = $(SAL_CORE_GAP) $(SAL_CORE_GAP) $(SAL_CORE_END) $(SAL_CORE_END)
endif

export MACRO_PLACE_HALO = 2 2

# The ingress places its sample RAM macros by hand. Its hold repair keeps a
# 20 ps margin, because without one a path missed hold by 2.1 ps at the BC
# corner after routing.
ifeq ($(SAL_UNIT),sal_ingress)
export MACRO_PLACEMENT_TCL = $(SAL_ROOT)/syn/sal_ingress_macros.tcl
export HOLD_SLACK_MARGIN   = 20
endif

# The context places its fifteen context RAM macros by hand for the same
# reason, and keeps the ingress's hold margin. Its clock tree of about 11,000
# registers is five buffers deep, with an insertion delay of about 350 ps, so
# its inputs are taken as launched 300 ps late (see the SDC).
ifeq ($(SAL_UNIT),sal_context)
export MACRO_PLACEMENT_TCL = $(SAL_ROOT)/syn/sal_context_macros.tcl
export HOLD_SLACK_MARGIN   = 20
export SAL_LAUNCH_LATENCY  = 300
endif

# The lock detector registers its 1,138 channel-state inputs directly, and
# with inputs launched at the clock edge its hold repair ran out of buffers
# at 653 failing endpoints (-88 ps worst). In the carrier these inputs come
# from registers on the same clock tree, so they are taken as launched
# 100 ps late.
ifeq ($(SAL_UNIT),sal_lock_detector)
export SAL_LAUNCH_LATENCY  = 100
endif

# The frequency search places its ten RAM macros by hand, for the same reason.
ifeq ($(SAL_UNIT),sal_freq_search)
export MACRO_PLACEMENT_TCL = $(SAL_ROOT)/syn/sal_freq_search_macros.tcl
export HOLD_SLACK_MARGIN   = 20
endif
