# ============================================================================
# Makefile: lint, elaboration, simulation tests and formatting
# ============================================================================

BUILD_DIR ?= build
TOP       ?= sal_demod
RTL_F     ?= rtl/sal_demod.f
ASAP7_F   ?= rtl/common/asap7/asap7.f
LINT_VLT  ?= rtl/lint/verilator.vlt

VERILATOR      ?= verilator
SLANG          ?= slang
YOSYS          ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format

SV_SOURCES = $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)

# Expands a list of sources, passing .f file lists with -f
file_args = $(foreach file,$(1),$(if $(filter %.f,$(file)),-f $(file),$(file)))

.PHONY: all lint elab test format format-check clean FORCE

all: lint test elab

# ============================================================================
# Lint
# ============================================================================
# Both builds are checked: behavioural RAMs and the ASAP7 macro grid.
lint:
	$(VERILATOR) --lint-only --quiet -Wall --top-module $(TOP) $(LINT_VLT) -f $(RTL_F)
	$(VERILATOR) --lint-only --quiet -Wall --top-module $(TOP) -DSAL_ASAP7 $(LINT_VLT) \
	  -f $(RTL_F) -f $(ASAP7_F)
	$(SLANG) --quiet -Werror --top $(TOP) -f $(RTL_F)
	$(SLANG) --quiet -Werror --top $(TOP) -DSAL_ASAP7 -f $(RTL_F) -f $(ASAP7_F)

# ============================================================================
# Elaboration checks
# ============================================================================
# The front end drives a variable that nothing assigns from an x-valued
# buffer. Those buffers are turned into $anyseq cells and named before the
# check fails. Latches, loops and multiple drivers are checked after proc.
ELAB_CHECKS = hierarchy -check -top $(TOP); \
  setundef -anyseq t:$$buf; \
  select -list t:$$anyseq %co:+$$anyseq[Y] %co:+$$buf[A] %co:+$$buf[Y] w:* %i; \
  select -assert-none t:$$anyseq; \
  proc; \
  flatten; \
  select -assert-none t:$$dlatch* t:$$adlatch* t:$$dlatchsr* t:$$sr; \
  check -assert; \
  scc -expect 0

elab:
	@mkdir -p $(BUILD_DIR)/elab
	$(YOSYS) -q -l $(BUILD_DIR)/elab/behavioural.log \
	  -p 'read_slang --top $(TOP) -f $(RTL_F); $(ELAB_CHECKS)' \
	  || { tail -n 20 $(BUILD_DIR)/elab/behavioural.log; exit 1; }
	$(YOSYS) -q -l $(BUILD_DIR)/elab/asap7.log \
	  -p 'read_slang --top $(TOP) -DSAL_ASAP7 -f $(RTL_F) -f $(ASAP7_F); $(ELAB_CHECKS)' \
	  || { tail -n 20 $(BUILD_DIR)/elab/asap7.log; exit 1; }

# ============================================================================
# Tests
# ============================================================================
# A test named T is declared by adding T to TESTS and setting T_TOP (top
# module) and T_FILES (sources and .f lists). T_ARGS holds plusargs and
# T_FLAGS extra Verilator options such as -G parameters or defines. Each test
# is built in $(BUILD_DIR)/T and passes when it exits with status zero and its
# last line of output is PASS.

TESTS += sal_fifo
sal_fifo_TOP   := tb_sal_fifo
sal_fifo_FILES := rtl/common/common.f dv/unit/common/tb_sal_fifo.sv
sal_fifo_ARGS  := +seed=1

TESTS += sal_fifo_depth1
sal_fifo_depth1_TOP   := tb_sal_fifo
sal_fifo_depth1_FILES := rtl/common/common.f dv/unit/common/tb_sal_fifo.sv
sal_fifo_depth1_ARGS  := +seed=2
sal_fifo_depth1_FLAGS := -GDEPTH=1

TESTS += sal_rr_arbiter
sal_rr_arbiter_TOP   := tb_sal_rr_arbiter
sal_rr_arbiter_FILES := rtl/common/common.f dv/unit/common/tb_sal_rr_arbiter.sv
sal_rr_arbiter_ARGS  := +seed=1

TESTS += sal_rr_arbiter_n5
sal_rr_arbiter_n5_TOP   := tb_sal_rr_arbiter
sal_rr_arbiter_n5_FILES := rtl/common/common.f dv/unit/common/tb_sal_rr_arbiter.sv
sal_rr_arbiter_n5_ARGS  := +seed=3
sal_rr_arbiter_n5_FLAGS := -GN=5

TESTS += sal_ram_sample
sal_ram_sample_TOP   := tb_sal_ram_1r1w
sal_ram_sample_FILES := rtl/common/common.f dv/unit/common/tb_sal_ram_1r1w.sv
sal_ram_sample_ARGS  := +seed=1

TESTS += sal_ram_sample_asap7
sal_ram_sample_asap7_TOP   := tb_sal_ram_1r1w
sal_ram_sample_asap7_FILES := rtl/common/common.f $(ASAP7_F) dv/unit/common/tb_sal_ram_1r1w.sv
sal_ram_sample_asap7_ARGS  := +seed=1
sal_ram_sample_asap7_FLAGS := -DSAL_ASAP7 -GDEPTH=1024 -GWIDTH=64 -GMASK_WIDTH=2

TESTS += sal_ram_context_asap7
sal_ram_context_asap7_TOP   := tb_sal_ram_1r1w
sal_ram_context_asap7_FILES := rtl/common/common.f $(ASAP7_F) dv/unit/common/tb_sal_ram_1r1w.sv
sal_ram_context_asap7_ARGS  := +seed=1
sal_ram_context_asap7_FLAGS := -DSAL_ASAP7 -GDEPTH=48 -GWIDTH=960 -GMASK_WIDTH=1

# Random initial state in every test
VERILATOR_TEST_FLAGS = --binary --timing --assert -Wall -j 2 --timescale 1ns/1ps \
  --x-assign unique --x-initial unique \
  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2" \
  $(LINT_VLT)
SIM_FLAGS = +verilator+rand+reset+2 +verilator+seed+1

test: $(foreach test,$(TESTS),$(BUILD_DIR)/$(test)/status)
	@passed=0; failed=0; \
	for test in $(TESTS); do \
	  if [ "$$(cat $(BUILD_DIR)/$$test/status)" = PASS ]; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	    echo "FAIL $$test: $(BUILD_DIR)/$$test/build.log run.log"; \
	  fi; \
	done; \
	echo "test: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Records PASS or FAIL and leaves the verdict to the test target, so every
# test runs even after a failure.
$(BUILD_DIR)/%/status: FORCE
	@mkdir -p $(@D)
	@rm -f $(@D)/run.log
	@echo FAIL > $@
	@echo "[test] $*"
	@if [ -z "$($*_TOP)" ]; then \
	  echo "$*: no $*_TOP declared" | tee $(@D)/build.log; \
	elif ! $(VERILATOR) $(VERILATOR_TEST_FLAGS) --Mdir $(@D)/obj -o sim \
	    --top-module $($*_TOP) $($*_FLAGS) $(call file_args,$($*_FILES)) \
	    > $(@D)/build.log 2>&1; then \
	  tail -n 20 $(@D)/build.log; \
	elif ! $(@D)/obj/sim $(SIM_FLAGS) $($*_ARGS) > $(@D)/run.log 2>&1; then \
	  tail -n 20 $(@D)/run.log; \
	elif [ "$$(grep -v '^- ' $(@D)/run.log | tail -n 1)" != PASS ]; then \
	  echo "$*: no final PASS line"; \
	  tail -n 20 $(@D)/run.log; \
	else \
	  echo PASS > $@; \
	fi; \
	echo "[test] $*: $$(cat $@)"

FORCE:

# ============================================================================
# Formatting
# ============================================================================
format:
	$(VERIBLE_FORMAT) --inplace $(SV_SOURCES)

format-check:
	$(VERIBLE_FORMAT) --verify --inplace $(SV_SOURCES)

clean:
	rm -rf $(BUILD_DIR)
