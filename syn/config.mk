# ============================================================================
# config.mk: OpenROAD flow settings for sal_demod on ASAP7
# ============================================================================

SAL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Expands a source list, following nested -f lists
sal_sources = $(if $(1),$(foreach entry,$(shell sed -e 's://.*::' -e 's:^-f *:@:' $(SAL_ROOT)/$(1)),$(if \
  $(filter @%,$(entry)),$(call sal_sources,$(entry:@%=%)),$(SAL_ROOT)/$(entry))))

# ============================================================================
# Design
# ============================================================================
export PLATFORM    = asap7
export DESIGN_NAME = sal_demod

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
export CORE_UTILIZATION = 40
export MACRO_PLACE_HALO = 2 2
