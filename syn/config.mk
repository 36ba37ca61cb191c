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
# register-file macros included. The block is sized from its cell area.
SAL_DIE_SIDE_sal_scheduler = 72
SAL_DIE_SIDE_sal_egress    = 72
SAL_DIE_SIDE_sal_ingress   = 90
SAL_DIE_SIDE_sal_context   = 130
SAL_DIE_SIDE_sal_frontend  = 140
SAL_DIE_SIDE_sal_control   = 140
SAL_DIE_SIDE_sal_carrier   = 140
SAL_DIE_SIDE_sal_equalizer = 245

SAL_DIE_SIDE := $(SAL_DIE_SIDE_$(SAL_UNIT))
SAL_CORE_GAP := 1.08

ifeq ($(SAL_DIE_SIDE),)
export CORE_UTILIZATION = 40
else
export DIE_AREA  = 0 0 $(SAL_DIE_SIDE) $(SAL_DIE_SIDE)
SAL_CORE_END := $(shell awk 'BEGIN { print $(SAL_DIE_SIDE) - $(SAL_CORE_GAP) }')
export CORE_AREA = $(SAL_CORE_GAP) $(SAL_CORE_GAP) $(SAL_CORE_END) $(SAL_CORE_END)
endif

export MACRO_PLACE_HALO = 2 2
