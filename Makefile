# ============================================================================
# Makefile: lint, elaboration, tests, proofs, synthesis, layout and formatting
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
SBY            ?= sby

SV_SOURCES = $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)

# ============================================================================
# Compiler cache
# ============================================================================
# Test builds compile through ccache when it is installed, with one cache in
# the top build folder. The coverage and mutant builds below that folder use
# the same cache, so a mutant build compiles only the files its change
# touches. Without ccache every file is compiled and the binaries are the same.
CCACHE := $(shell command -v ccache 2> /dev/null)
ifeq ($(MAKELEVEL),0)
export CCACHE_DIR := $(abspath $(BUILD_DIR))/ccache
endif

# Verilator's precompiled headers are new in every build, so the cache
# compares headers by content and ignores their times and defines. The locale
# is ignored too, because the mutant script sets its own.
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime,locale

# Expands a list of sources, passing .f file lists with -f
file_args = $(foreach file,$(1),$(if $(filter %.f,$(file)),-f $(file),$(file)))

.PHONY: all lint elab test acquire ser coverage mutants formal synth pnr format format-check clean FORCE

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

# In the ASAP7 build every memory with a write port must be a macro model, so
# no flop array outside the RAM wrapper is inferred as a memory.
ELAB_MEMORY_CHECK = memory_collect; \
  select -assert-none t:$$mem_v2 r:WR_PORTS>0 %i */*u_model.memory %d

elab:
	@mkdir -p $(BUILD_DIR)/elab
	$(YOSYS) -q -l $(BUILD_DIR)/elab/behavioural.log \
	  -p 'read_slang --top $(TOP) -f $(RTL_F); $(ELAB_CHECKS)' \
	  || { tail -n 20 $(BUILD_DIR)/elab/behavioural.log; exit 1; }
	$(YOSYS) -q -l $(BUILD_DIR)/elab/asap7.log \
	  -p 'read_slang --top $(TOP) -DSAL_ASAP7 -f $(RTL_F) -f $(ASAP7_F); $(ELAB_CHECKS); $(ELAB_MEMORY_CHECK)' \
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

TESTS += sal_ingress
sal_ingress_TOP   := tb_sal_ingress
sal_ingress_FILES := dv/model/sal_model.vlt rtl/sal_pkg.sv rtl/common/common.f rtl/sal_ingress.sv \
  dv/unit/ingress/tb_sal_ingress.sv
sal_ingress_ARGS  := +seed=1

TESTS += sal_ingress_asap7
sal_ingress_asap7_TOP   := tb_sal_ingress
sal_ingress_asap7_FILES := dv/model/sal_model.vlt rtl/sal_pkg.sv rtl/common/common.f $(ASAP7_F) rtl/sal_ingress.sv \
  dv/unit/ingress/tb_sal_ingress.sv
sal_ingress_asap7_ARGS  := +seed=2
sal_ingress_asap7_FLAGS := -DSAL_ASAP7

TESTS += sal_frontend
sal_frontend_TOP   := tb_sal_frontend
sal_frontend_FILES := dv/model/sal_model.vlt rtl/sal_pkg.sv rtl/common/common.f \
  rtl/sal_t2_fifo.sv rtl/sal_fe_pass.sv rtl/sal_frontend.sv \
  dv/model/sal_model_pkg.sv dv/unit/frontend/tb_sal_frontend.sv
sal_frontend_FLAGS := +incdir+dv/model +incdir+dv/unit/common
sal_frontend_ARGS  := +seed=1

# A four-channel front end, as laid out, against the full front end with the
# other channels disabled
TESTS += sal_fe_reduced
sal_fe_reduced_TOP   := tb_sal_fe_reduced
sal_fe_reduced_FILES := dv/model/sal_model.vlt rtl/sal_pkg.sv rtl/common/common.f \
  rtl/sal_t2_fifo.sv rtl/sal_fe_pass.sv rtl/sal_frontend.sv dv/unit/frontend/tb_sal_fe_reduced.sv
sal_fe_reduced_FLAGS := +incdir+dv/unit/common
sal_fe_reduced_ARGS  := +seed=1

TESTS += sal_engine
sal_engine_TOP   := tb_sal_engine
sal_engine_FILES := dv/model/sal_model.vlt rtl/sal_pkg.sv rtl/common/common.f \
  rtl/sal_eq_filter_lane.sv rtl/sal_eq_update_lane.sv rtl/sal_equalizer.sv \
  rtl/sal_phasor.sv rtl/sal_slicer.sv rtl/sal_trial_slicer.sv rtl/sal_detector.sv rtl/sal_error_power.sv \
  rtl/sal_stop_and_go.sv rtl/sal_phase_loop.sv rtl/sal_lock_detector.sv rtl/sal_search_capture.sv \
  rtl/sal_carrier_headers.sv rtl/sal_carrier.sv dv/model/sal_model_pkg.sv dv/unit/engine/tb_sal_engine.sv
sal_engine_FLAGS := +incdir+dv/model +incdir+dv/unit/common
sal_engine_ARGS  := +seed=1

# A six-tap engine, as laid out, against the full engine with the other taps
# held at zero
TESTS += sal_eq_reduced
sal_eq_reduced_TOP   := tb_sal_eq_reduced
sal_eq_reduced_FILES := dv/model/sal_model.vlt rtl/sal_pkg.sv rtl/sal_eq_filter_lane.sv \
  rtl/sal_eq_update_lane.sv rtl/sal_equalizer.sv dv/unit/engine/tb_sal_eq_reduced.sv
sal_eq_reduced_FLAGS := +incdir+dv/unit/common
sal_eq_reduced_ARGS  := +seed=1

# The model against its Python twin on random vectors
TESTS += model_check
$(BUILD_DIR)/model_check/status: FORCE
	@mkdir -p $(@D)
	@echo FAIL > $@
	@echo "[test] model_check"
	@if dv/model/check_model.sh $(@D) 1 > $(@D)/run.log 2>&1; then echo PASS > $@; \
	else tail -n 20 $(@D)/run.log; fi
	@echo "[test] model_check: $$(cat $@)"

TESTS += sal_scheduler
sal_scheduler_TOP   := tb_sal_scheduler
sal_scheduler_FILES := dv/model/sal_model.vlt rtl/sal_pkg.sv rtl/common/common.f \
  rtl/sal_scheduler.sv dv/unit/scheduler/tb_sal_scheduler.sv
sal_scheduler_ARGS  := +seed=1

TESTS += sal_control
sal_control_TOP   := tb_sal_control
sal_control_FILES := dv/model/sal_model.vlt rtl/sal_pkg.sv rtl/common/common.f rtl/sal_admission.sv \
  rtl/sal_control_regs.sv rtl/sal_counters.sv rtl/sal_control.sv dv/unit/control/tb_sal_control.sv
sal_control_ARGS  := +seed=1

# Random admissible rate mixes through ingress, the front end and the
# scheduler, with the engine retiring at its fixed latency. make throughput
# runs the same binary on more mixes and phases.
THROUGHPUT_FILES := dv/model/sal_model.vlt rtl/sal_pkg.sv rtl/common/common.f rtl/sal_ingress.sv \
  rtl/sal_t2_fifo.sv rtl/sal_fe_pass.sv rtl/sal_frontend.sv rtl/sal_scheduler.sv \
  dv/unit/throughput/tb_sal_throughput.sv

TESTS += sal_throughput
sal_throughput_TOP   := tb_sal_throughput
sal_throughput_FILES := $(THROUGHPUT_FILES)
sal_throughput_FLAGS := +incdir+dv/unit/common
sal_throughput_ARGS  := +seed=1 +mixes=10 +phases=2 +fast_symbols=3000

TESTS += sal_freq_search
sal_freq_search_TOP   := tb_sal_freq_search
sal_freq_search_FILES := dv/model/sal_model.vlt rtl/sal_pkg.sv rtl/common/common.f \
  rtl/sal_twiddle_rom.sv rtl/sal_freq_search.sv dv/model/sal_model_pkg.sv \
  dv/unit/search/tb_sal_freq_search.sv
sal_freq_search_FLAGS := +incdir+dv/model +incdir+dv/unit/common
sal_freq_search_ARGS  := +seed=1

# Credit restarts requested by the sink, against a model of the sink credit
# rules
TESTS += sal_egress_restart
sal_egress_restart_TOP   := tb_sal_egress_restart
sal_egress_restart_FILES := dv/model/sal_model.vlt rtl/sal_pkg.sv rtl/common/common.f \
  rtl/sal_egress.sv dv/unit/egress/tb_sal_egress_restart.sv
sal_egress_restart_FLAGS := +incdir+dv/unit/common
sal_egress_restart_ARGS  := +seed=1

# Top-level tests. Stimulus is generated into the build folder from the case
# files. The three tests share the binary built for top_smoke, and top_solo
# runs every channel of mix16 alone and compares its output with mix16's.
TB_HARNESS_FILES := dv/top/sal_apb_if.sv dv/top/sal_tb_harness.sv
TOP_TB_BENCH     := dv/model/sal_model.vlt dv/model/sal_model_pkg.sv dv/top/sal_tb_pkg.sv \
  dv/top/sal_scenario_pkg.sv $(TB_HARNESS_FILES) dv/top/tb_sal_demod.sv
TOP_TB_FILES     := $(RTL_F) $(TOP_TB_BENCH)
TOP_TB_SIM        = $(BUILD_DIR)/top_smoke/obj/sim
SOLO_CHANNELS    := 00 01 02 03 04 05 06 07 08 09 10 11 12 13 14 15

$(BUILD_DIR)/stim/%/done: dv/tests/cases/%.json dv/scripts/sal_stimulus.py
	@mkdir -p $(@D)
	python3 dv/scripts/sal_stimulus.py --case $< --out $(@D) > $(@D)/generate.log
	@touch $@

# Runs the shared binary with plusargs $(1), logging to $(2). A failed build
# of top_smoke leaves an older binary behind, so nothing runs unless
# top_smoke passed.
top_run = { grep -qx PASS $(BUILD_DIR)/top_smoke/status \
  || { echo "FAIL: top_smoke did not pass, so its binary is not run" > $(2); false; }; } \
  && $(TOP_TB_SIM) $(SIM_FLAGS) $(1) > $(2) 2>&1 \
  && [ "$$(grep -v '^- ' $(2) | tail -n 1)" = PASS ]

TESTS += top_smoke
top_smoke_TOP   := tb_sal_demod
top_smoke_FILES := $(TOP_TB_FILES)
top_smoke_FLAGS := +incdir+dv/model +incdir+dv/top
top_smoke_ARGS  := +test=smoke +seed=1 +stim=$(BUILD_DIR)/stim/smoke
$(BUILD_DIR)/top_smoke/status: $(BUILD_DIR)/stim/smoke/done

TESTS += top_mix16
top_mix16_ARGS := +test=mix16 +seed=2 +stim=$(BUILD_DIR)/stim/mix16 +out=$(BUILD_DIR)/top_mix16
$(BUILD_DIR)/top_mix16/status: $(BUILD_DIR)/top_smoke/status $(BUILD_DIR)/stim/mix16/done FORCE
	$(call top_traffic,top_mix16,mix16)

# Fifteen channels at 5.86 Msym/s and one at 8 Msym/s, the equal-rate
# channels paced in phase, so their samples arrive in channel order
TESTS += top_in_phase16
top_in_phase16_ARGS := +test=mix16 +seed=2 +stim=$(BUILD_DIR)/stim/in_phase16 +stall=0 +pace_in_phase \
  +out=$(BUILD_DIR)/top_in_phase16
$(BUILD_DIR)/top_in_phase16/status: $(BUILD_DIR)/top_smoke/status $(BUILD_DIR)/stim/in_phase16/done FORCE
	$(call top_traffic,top_in_phase16,in_phase16)

# top_mix16 again on the register-file macro models, whose reads of a row
# being written return corrupt data
TESTS += top_mix16_asap7
top_mix16_asap7_TOP   := tb_sal_demod
top_mix16_asap7_FILES := $(TOP_TB_FILES) $(ASAP7_F)
top_mix16_asap7_FLAGS := +incdir+dv/model +incdir+dv/top -DSAL_ASAP7
top_mix16_asap7_ARGS  := +test=mix16 +seed=2 +stim=$(BUILD_DIR)/stim/mix16 \
  +out=$(BUILD_DIR)/top_mix16_asap7
$(BUILD_DIR)/top_mix16_asap7/status: $(BUILD_DIR)/stim/mix16/done

TESTS += top_solo
top_solo_ARGS := +test=solo +seed=3 +stim=$(BUILD_DIR)/stim/mix16 +out=$(BUILD_DIR)/top_solo
$(BUILD_DIR)/top_solo/status: $(BUILD_DIR)/top_mix16/status FORCE
	@mkdir -p $(@D)
	@echo FAIL > $@
	@echo "[test] top_solo"
	@failed=0; \
	for channel in $(SOLO_CHANNELS); do \
	  if ! { $(call top_run,$(top_solo_ARGS) +solo=$$channel,$(@D)/run_ch$$channel.log); }; then \
	    echo "top_solo: channel $$channel failed"; \
	    tail -n 20 $(@D)/run_ch$$channel.log; \
	    failed=1; \
	  elif ! cmp $(BUILD_DIR)/top_mix16/out_mix16_ch$$channel.txt \
	      $(@D)/out_solo_ch$$channel.txt; then \
	    failed=1; \
	  fi; \
	done; \
	if [ $$failed -eq 0 ]; then echo PASS > $@; fi
	@echo "[test] top_solo: $$(cat $@)"

# Register map, admission, partition, reset and interrupt tests. They share
# the binary built for regs_map and select their test with +test.
REGS_TB_FILES := $(RTL_F) dv/model/sal_model.vlt dv/model/sal_model_pkg.sv $(TB_HARNESS_FILES) \
  dv/top/tb_sal_regs.sv
REGS_TB_SIM    = $(BUILD_DIR)/regs_map/obj/sim
REGS_SHARED   := regs_admission regs_partition regs_reset regs_irq regs_race

regs_run = $(REGS_TB_SIM) $(SIM_FLAGS) $(1) > $(2) 2>&1 \
  && [ "$$(grep -v '^- ' $(2) | tail -n 1)" = PASS ]

TESTS += regs_map
regs_map_TOP   := tb_sal_regs
regs_map_FILES := $(REGS_TB_FILES)
regs_map_FLAGS := +incdir+dv/model
regs_map_ARGS  := +test=map +seed=1

TESTS += $(REGS_SHARED)
regs_admission_ARGS := +test=admission +seed=2
regs_partition_ARGS := +test=partition +seed=3 +stim=$(BUILD_DIR)/stim/smoke
regs_reset_ARGS     := +test=reset +seed=4 +stim=$(BUILD_DIR)/stim/smoke
regs_irq_ARGS       := +test=irq +seed=5
regs_race_ARGS      := +test=race +seed=6

$(BUILD_DIR)/regs_partition/status $(BUILD_DIR)/regs_reset/status: $(BUILD_DIR)/stim/smoke/done
$(foreach test,$(REGS_SHARED),$(BUILD_DIR)/$(test)/status): \
  $(BUILD_DIR)/%/status: $(BUILD_DIR)/regs_map/status FORCE
	@mkdir -p $(@D)
	@echo FAIL > $@
	@echo "[test] $*"
	@if [ ! -x $(REGS_TB_SIM) ]; then \
	  echo "$*: no binary, regs_map did not build"; \
	elif $(call regs_run,$($*_ARGS),$(@D)/run.log); then \
	  echo PASS > $@; \
	else \
	  tail -n 20 $(@D)/run.log; \
	fi
	@echo "[test] $*: $$(cat $@)"

# Traffic tests on the shared binary. Each runs with the plusargs in T_ARGS
# and compares the dumps of the channels in T_SOLO, which the test must leave
# unchanged, with their top_solo dumps.
# Runs top-level test $(1) under the dump name $(2)
define top_traffic
	@mkdir -p $(@D)
	@echo FAIL > $@
	@echo "[test] $(1)"
	@failed=0; \
	if ! { $(call top_run,$($(1)_ARGS),$(@D)/run.log); }; then \
	  tail -n 20 $(@D)/run.log; \
	  failed=1; \
	fi; \
	for channel in $($(1)_SOLO); do \
	  if ! cmp $(BUILD_DIR)/top_solo/out_solo_ch$$channel.txt $(@D)/out_$(2)_ch$$channel.txt; then \
	    failed=1; \
	  fi; \
	done; \
	if [ $$failed -eq 0 ]; then echo PASS > $@; fi
	@echo "[test] $(1): $$(cat $@)"
endef

TESTS += top_chan_reset
top_chan_reset_ARGS := +test=chan_reset +seed=4 +stim=$(BUILD_DIR)/stim/mix16 \
  +out=$(BUILD_DIR)/top_chan_reset
top_chan_reset_SOLO := 01 02 03 06 07 08 11 12 13 14
$(BUILD_DIR)/top_chan_reset/status: $(BUILD_DIR)/top_solo/status FORCE
	$(call top_traffic,top_chan_reset,chan_reset)

TESTS += top_isolation
top_isolation_ARGS := +test=isolation +seed=5 +stim=$(BUILD_DIR)/stim/iso16 \
  +out=$(BUILD_DIR)/top_isolation
top_isolation_SOLO := $(filter-out 05,$(SOLO_CHANNELS))
$(BUILD_DIR)/top_isolation/status: $(BUILD_DIR)/top_solo/status $(BUILD_DIR)/stim/iso16/done FORCE
	$(call top_traffic,top_isolation,isolation)

# Ten channels fed noise for 1.2 M cycles and then their signal, beside four
# fed the signal throughout, all at 3.8 Msym/s with sink credits and
# m_axis_tready always available
TESTS += top_noise_return
top_noise_return_ARGS := +test=noise_return +seed=30 +stim=$(BUILD_DIR)/stim/noise_return \
  +stim_alt=$(BUILD_DIR)/stim/noise_return_alt +out=$(BUILD_DIR)/top_noise_return \
  +max_cycles=3000000
$(BUILD_DIR)/top_noise_return/status: $(BUILD_DIR)/top_smoke/status $(BUILD_DIR)/stim/noise_return/done \
  $(BUILD_DIR)/stim/noise_return_alt/done FORCE
	$(call top_traffic,top_noise_return,noise_return)

TESTS += top_tready_stall
top_tready_stall_ARGS := +test=tready_stall +seed=6 +stim=$(BUILD_DIR)/stim/mix16 \
  +out=$(BUILD_DIR)/top_tready_stall
$(BUILD_DIR)/top_tready_stall/status: $(BUILD_DIR)/top_smoke/status $(BUILD_DIR)/stim/mix16/done FORCE
	$(call top_traffic,top_tready_stall,tready_stall)

TESTS += top_slow_sink
top_slow_sink_ARGS := +test=slow_sink +seed=7 +stim=$(BUILD_DIR)/stim/mix16 \
  +out=$(BUILD_DIR)/top_slow_sink
top_slow_sink_SOLO := $(filter-out 00,$(SOLO_CHANNELS))
$(BUILD_DIR)/top_slow_sink/status: $(BUILD_DIR)/top_solo/status FORCE
	$(call top_traffic,top_slow_sink,slow_sink)

# Resets of the sink alone on credit_clear in traffic, one of them with a beat
# waiting, while channel 5 is blocked for want of sink credits
TESTS += top_sink_reset
top_sink_reset_ARGS := +test=sink_reset +seed=30 +stim=$(BUILD_DIR)/stim/sink_reset \
  +out=$(BUILD_DIR)/top_sink_reset
$(BUILD_DIR)/top_sink_reset/status: $(BUILD_DIR)/top_smoke/status $(BUILD_DIR)/stim/sink_reset/done FORCE
	$(call top_traffic,top_sink_reset,sink_reset)

TESTS += top_commit_sweep
top_commit_sweep_ARGS := +test=commit_sweep +seed=8 +stim=$(BUILD_DIR)/stim/mix16 \
  +out=$(BUILD_DIR)/top_commit_sweep
top_commit_sweep_SOLO := $(filter-out 07,$(SOLO_CHANNELS))
$(BUILD_DIR)/top_commit_sweep/status: $(BUILD_DIR)/top_solo/status FORCE
	$(call top_traffic,top_commit_sweep,commit_sweep)

# Acquisition tests on the shared binary. Every channel starts from the
# block's reset configuration, and MEASURE lines give the first symbol each
# channel shows locked. top_false_lock compares its two bystanders with solo
# runs of its own case.
TESTS += top_acquire
top_acquire_ARGS := +test=acquire +seed=11 +stim=$(BUILD_DIR)/stim/acq_short \
  +out=$(BUILD_DIR)/top_acquire
$(BUILD_DIR)/top_acquire/status: $(BUILD_DIR)/top_smoke/status $(BUILD_DIR)/stim/acq_short/done FORCE
	$(call top_traffic,top_acquire,acquire)

TESTS += top_false_lock
top_false_lock_ARGS := +test=false_lock +seed=12 +stim=$(BUILD_DIR)/stim/false_lock \
  +stim_alt=$(BUILD_DIR)/stim/false_lock_alt +out=$(BUILD_DIR)/top_false_lock
top_false_lock_SOLO := 06 07
$(BUILD_DIR)/top_false_lock/status: $(BUILD_DIR)/top_smoke/status $(BUILD_DIR)/stim/false_lock/done \
  $(BUILD_DIR)/stim/false_lock_alt/done FORCE
	@mkdir -p $(@D)/solo
	@echo FAIL > $@
	@echo "[test] top_false_lock"
	@failed=0; \
	for channel in $(top_false_lock_SOLO); do \
	  if ! { $(call top_run,+test=solo +seed=3 +solo=$$channel +stim=$(BUILD_DIR)/stim/false_lock \
	      +out=$(@D)/solo,$(@D)/solo/run_ch$$channel.log); }; then \
	    echo "top_false_lock: solo run of channel $$channel failed"; \
	    tail -n 20 $(@D)/solo/run_ch$$channel.log; \
	    failed=1; \
	  fi; \
	done; \
	if ! { $(call top_run,$(top_false_lock_ARGS),$(@D)/run.log); }; then \
	  tail -n 20 $(@D)/run.log; \
	  failed=1; \
	fi; \
	for channel in $(top_false_lock_SOLO); do \
	  if ! cmp $(@D)/solo/out_solo_ch$$channel.txt $(@D)/out_false_lock_ch$$channel.txt; then \
	    failed=1; \
	  fi; \
	done; \
	if [ $$failed -eq 0 ]; then echo PASS > $@; fi
	@echo "[test] top_false_lock: $$(cat $@)"

TESTS += top_false_acq
top_false_acq_ARGS := +test=false_acq +seed=13 +stim=$(BUILD_DIR)/stim/false_acq \
  +out=$(BUILD_DIR)/top_false_acq
$(BUILD_DIR)/top_false_acq/status: $(BUILD_DIR)/top_smoke/status $(BUILD_DIR)/stim/false_acq/done FORCE
	$(call top_traffic,top_false_acq,false_acq)

TESTS += top_false_hiqam
top_false_hiqam_ARGS := +test=false_hiqam +seed=26 +stim=$(BUILD_DIR)/stim/false_hiqam \
  +out=$(BUILD_DIR)/top_false_hiqam +max_cycles=3000000
$(BUILD_DIR)/top_false_hiqam/status: $(BUILD_DIR)/top_smoke/status $(BUILD_DIR)/stim/false_hiqam/done FORCE
	$(call top_traffic,top_false_hiqam,false_hiqam)

TESTS += top_mode_change
top_mode_change_ARGS := +test=mode_change +seed=14 +stim=$(BUILD_DIR)/stim/mode_change \
  +out=$(BUILD_DIR)/top_mode_change +max_cycles=2500000
$(BUILD_DIR)/top_mode_change/status: $(BUILD_DIR)/top_smoke/status $(BUILD_DIR)/stim/mode_change/done FORCE
	$(call top_traffic,top_mode_change,mode_change)

# Lock detector tests of the gain-one modes. top_declare_gain1 splices the
# noise of its second case into two channels and then restores their signal.
TESTS += top_noise_hiqam
top_noise_hiqam_ARGS := +test=noise_hiqam +seed=20 +stim=$(BUILD_DIR)/stim/noise_hiqam \
  +out=$(BUILD_DIR)/top_noise_hiqam
$(BUILD_DIR)/top_noise_hiqam/status: $(BUILD_DIR)/top_smoke/status $(BUILD_DIR)/stim/noise_hiqam/done FORCE
	$(call top_traffic,top_noise_hiqam,noise_hiqam)

TESTS += top_declare_gain1
top_declare_gain1_ARGS := +test=declare_gain1 +seed=21 +stim=$(BUILD_DIR)/stim/declare_gain1 \
  +stim_alt=$(BUILD_DIR)/stim/declare_gain1_alt +out=$(BUILD_DIR)/top_declare_gain1
$(BUILD_DIR)/top_declare_gain1/status: $(BUILD_DIR)/top_smoke/status $(BUILD_DIR)/stim/declare_gain1/done \
  $(BUILD_DIR)/stim/declare_gain1_alt/done FORCE
	$(call top_traffic,top_declare_gain1,declare_gain1)

TESTS += top_acq_lag72
top_acq_lag72_ARGS := +test=acq_lag72 +seed=22 +stim=$(BUILD_DIR)/stim/acq_lag72 \
  +out=$(BUILD_DIR)/top_acq_lag72
$(BUILD_DIR)/top_acq_lag72/status: $(BUILD_DIR)/top_smoke/status $(BUILD_DIR)/stim/acq_lag72/done FORCE
	$(call top_traffic,top_acq_lag72,acq_lag72)

TESTS += top_false_conv
top_false_conv_ARGS := +test=false_conv +seed=23 +stim=$(BUILD_DIR)/stim/false_conv \
  +out=$(BUILD_DIR)/top_false_conv
$(BUILD_DIR)/top_false_conv/status: $(BUILD_DIR)/top_smoke/status $(BUILD_DIR)/stim/false_conv/done FORCE
	$(call top_traffic,top_false_conv,false_conv)

# Frequency-search tests. top_search_backlog compares every channel but the
# one it reacquires with a solo run of its own case.
TESTS += top_search_backlog
top_search_backlog_ARGS := +test=search_backlog +seed=24 +stim=$(BUILD_DIR)/stim/search_backlog \
  +out=$(BUILD_DIR)/top_search_backlog
top_search_backlog_SOLO := $(filter-out 00,$(SOLO_CHANNELS))
$(BUILD_DIR)/top_search_backlog/status: $(BUILD_DIR)/top_smoke/status \
  $(BUILD_DIR)/stim/search_backlog/done FORCE
	@mkdir -p $(@D)/solo
	@echo FAIL > $@
	@echo "[test] top_search_backlog"
	@failed=0; \
	if ! { $(call top_run,$(top_search_backlog_ARGS),$(@D)/run.log); }; then \
	  tail -n 20 $(@D)/run.log; \
	  failed=1; \
	fi; \
	for channel in $(top_search_backlog_SOLO); do \
	  if ! { $(call top_run,+test=solo +seed=3 +solo=$$channel +stim=$(BUILD_DIR)/stim/search_backlog \
	      +out=$(@D)/solo,$(@D)/solo/run_ch$$channel.log); }; then \
	    echo "top_search_backlog: solo run of channel $$channel failed"; \
	    tail -n 20 $(@D)/solo/run_ch$$channel.log; \
	    failed=1; \
	  elif ! cmp $(@D)/solo/out_solo_ch$$channel.txt $(@D)/out_search_backlog_ch$$channel.txt; then \
	    failed=1; \
	  fi; \
	done; \
	if [ $$failed -eq 0 ]; then echo PASS > $@; fi
	@echo "[test] top_search_backlog: $$(cat $@)"

TESTS += top_search_stale
top_search_stale_ARGS := +test=search_stale +seed=25 +stim=$(BUILD_DIR)/stim/search_stale \
  +out=$(BUILD_DIR)/top_search_stale +max_cycles=4000000
$(BUILD_DIR)/top_search_stale/status: $(BUILD_DIR)/top_smoke/status $(BUILD_DIR)/stim/search_stale/done FORCE
	$(call top_traffic,top_search_stale,search_stale)

# Restarts while requests are queued and in service, with no lock required
TESTS += top_search_restart
top_search_restart_ARGS := +test=search_restart +seed=28 +stim=$(BUILD_DIR)/stim/search_restart \
  +out=$(BUILD_DIR)/top_search_restart
$(BUILD_DIR)/top_search_restart/status: $(BUILD_DIR)/top_smoke/status $(BUILD_DIR)/stim/search_restart/done \
  FORCE
	$(call top_traffic,top_search_restart,search_restart)

# A full turn of the search epoch in reacquires after a first seed, then the
# next seed, with SEARCH_START at zero
TESTS += top_seed_wrap
top_seed_wrap_ARGS := +test=seed_wrap +seed=30 +stim=$(BUILD_DIR)/stim/seed_wrap \
  +out=$(BUILD_DIR)/top_seed_wrap +max_cycles=600000
$(BUILD_DIR)/top_seed_wrap/status: $(BUILD_DIR)/top_smoke/status $(BUILD_DIR)/stim/seed_wrap/done FORCE
	$(call top_traffic,top_seed_wrap,seed_wrap)

# Seed and lock on one symbol. The Python model first confirms on the
# stimulus that every channel locks on its seed symbol at this start age, and
# the top level then runs the case against the class model.
SEED_LOCK_START := 128

TESTS += top_seed_lock
top_seed_lock_ARGS := +test=seed_lock +seed=27 +stim=$(BUILD_DIR)/stim/seed_lock \
  +search_start=$(SEED_LOCK_START) +out=$(BUILD_DIR)/top_seed_lock
$(BUILD_DIR)/top_seed_lock/status: $(BUILD_DIR)/top_smoke/status $(BUILD_DIR)/stim/seed_lock/done FORCE
	@mkdir -p $(@D)
	@echo FAIL > $@
	@echo "[test] top_seed_lock"
	@if ! python3 dv/scripts/sal_seed_lock.py --stim $(BUILD_DIR)/stim/seed_lock \
	    --search-start $(SEED_LOCK_START) > $(@D)/model.log 2>&1; then \
	  cat $(@D)/model.log; \
	  echo "top_seed_lock: the Python model does not lock on the seed symbol"; \
	elif ! { $(call top_run,$(top_seed_lock_ARGS),$(@D)/run.log); }; then \
	  tail -n 20 $(@D)/run.log; \
	else \
	  echo PASS > $@; \
	fi
	@echo "[test] top_seed_lock: $$(cat $@)"

# Exact mirror pairs in AUTO_GAIN1 with the search off, from a full
# initialization. The first window's eps sums of each pair must cancel within
# the bound of the detector's rounding.
TESTS += top_mirror
top_mirror_ARGS := +test=mirror +seed=28 +stim=$(BUILD_DIR)/stim/mirror +out=$(BUILD_DIR)/top_mirror
$(BUILD_DIR)/top_mirror/status: $(BUILD_DIR)/top_smoke/status $(BUILD_DIR)/stim/mirror/done FORCE
	$(call top_traffic,top_mirror,mirror)

TESTS += top_paper
top_paper_ARGS := +test=paper +seed=16 +stim=$(BUILD_DIR)/stim/paper +out=$(BUILD_DIR)/top_paper \
  +max_cycles=2000000
$(BUILD_DIR)/top_paper/status: $(BUILD_DIR)/top_smoke/status $(BUILD_DIR)/stim/paper/done FORCE
	$(call top_traffic,top_paper,paper)

# The full acquisition set and the seed sets beside it, outside continuous
# integration. Every run must lock within 6,500 symbols, and every symbol is
# checked against the model.
ACQUIRE_DIR  = $(BUILD_DIR)/acquire
ACQUIRE_SETS = acq16 $(basename $(notdir $(wildcard dv/tests/cases/acq16_b.json dv/tests/cases/acq16_c.json)))

acquire: $(BUILD_DIR)/top_smoke/status $(foreach set,$(ACQUIRE_SETS),$(BUILD_DIR)/stim/$(set)/done)
	@failed=0; \
	for set in $(ACQUIRE_SETS); do \
	  mkdir -p $(ACQUIRE_DIR)/$$set; \
	  echo "acquire: $$set"; \
	  if $(call top_run,+test=acquire16 +seed=15 +stim=$(BUILD_DIR)/stim/$$set \
	      +out=$(ACQUIRE_DIR)/$$set,$(ACQUIRE_DIR)/run_$$set.log); then \
	    grep -E '^(MEASURE (ch[0-9]+ lock|lock|locked)|MISS)' $(ACQUIRE_DIR)/run_$$set.log; \
	    echo "acquire: $$set: every run locked, every symbol matches the model"; \
	  else \
	    grep -E '^(MEASURE (ch[0-9]+ lock|lock|locked)|MISS|ACQFAIL|MISMATCH)' $(ACQUIRE_DIR)/run_$$set.log; \
	    tail -n 3 $(ACQUIRE_DIR)/run_$$set.log; \
	    echo "acquire: $$set: FAIL"; \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed

# The admissible-mix check of sal_throughput on 100 mixes at four arrival
# phases each, outside continuous integration
THROUGHPUT_DIR  = $(BUILD_DIR)/throughput
THROUGHPUT_ARGS = +seed=2 +mixes=100 +phases=4 +fast_symbols=3000

.PHONY: throughput

throughput: $(BUILD_DIR)/sal_throughput/status
	@test -x $(BUILD_DIR)/sal_throughput/obj/sim || { echo "throughput: sal_throughput did not build"; exit 1; }
	@mkdir -p $(THROUGHPUT_DIR)
	@if $(BUILD_DIR)/sal_throughput/obj/sim $(SIM_FLAGS) $(THROUGHPUT_ARGS) > $(THROUGHPUT_DIR)/run.log 2>&1 \
	    && [ "$$(grep -v '^- ' $(THROUGHPUT_DIR)/run.log | tail -n 1)" = PASS ]; then \
	  grep '^MEASURE' $(THROUGHPUT_DIR)/run.log; \
	  echo "throughput: PASS"; \
	else \
	  grep -E '^(FAILCASE|MEASURE)' $(THROUGHPUT_DIR)/run.log; \
	  tail -n 3 $(THROUGHPUT_DIR)/run.log; \
	  echo "throughput: FAIL"; \
	  exit 1; \
	fi

# Post-lock symbol error rate at three SNR points, sixteen channels at once,
# outside continuous integration. The same stimulus runs through the
# floating-point model, and the SNR at which each reaches SER 1e-3 is
# interpolated on log SER. The specification allows 0.3 dB between them.
SER_POINTS = 15 16 17
SER_DIR    = $(BUILD_DIR)/ser
SER_FLOAT  = python3 dv/model/sal_float_model.py

ser: $(BUILD_DIR)/top_smoke/status $(foreach snr,$(SER_POINTS),$(BUILD_DIR)/stim/ser$(snr)/done)
	@mkdir -p $(SER_DIR)
	@rm -f $(SER_DIR)/table.txt
	@for snr in $(SER_POINTS); do \
	  if ! { $(call top_run,+test=ser +seed=17 +stim=$(BUILD_DIR)/stim/ser$$snr +out=$(SER_DIR) \
	      +max_cycles=3000000,$(SER_DIR)/run_$$snr.log); }; then \
	    tail -n 20 $(SER_DIR)/run_$$snr.log; \
	    echo "ser: FAIL"; \
	    exit 1; \
	  fi; \
	  for channel in $(SOLO_CHANNELS); do \
	    $(SER_FLOAT) --stim $(BUILD_DIR)/stim/ser$$snr --channel $${channel#0} --json \
	      > $(SER_DIR)/float_$${snr}_ch$$channel.json || exit 1; \
	  done; \
	  rtl=$$(grep '^MEASURE ser_symbols' $(SER_DIR)/run_$$snr.log | awk '{ print $$5, $$3 }'); \
	  float=$$(cat $(SER_DIR)/float_$${snr}_ch*.json | python3 -c 'import json, sys; \
	    runs = [json.loads(line)["ser"] for line in sys.stdin]; \
	    print(sum(r["errors"] for r in runs if r), sum(r["symbols"] for r in runs if r))'); \
	  echo "$$snr $$rtl $$float" >> $(SER_DIR)/table.txt; \
	done
	@awk 'function cross(column,   k, a, b) { \
	    for (k = 1; k < NR; k++) { \
	      a = log(err[k, column] / sym[k, column]) / log(10); \
	      b = log(err[k + 1, column] / sym[k + 1, column]) / log(10); \
	      if (a >= -3 && b < -3) return snr[k] + (snr[k + 1] - snr[k]) * (-3 - a) / (b - a); \
	    } \
	    return "none"; \
	  } \
	  { snr[NR] = $$1; err[NR, 1] = $$2 + 0.5; sym[NR, 1] = $$3; err[NR, 2] = $$4 + 0.5; sym[NR, 2] = $$5; \
	    printf "SER %s dB: RTL %d of %d, float %d of %d\n", $$1, $$2, $$3, $$4, $$5 } \
	  END { r = cross(1); f = cross(2); printf "SER 1e-3 at: RTL %s dB, float %s dB\n", r, f; \
	    if (r == "none" || f == "none") { print "ser: 1e-3 not bracketed"; exit 1 } \
	    d = r - f; if (d < 0) d = -d; printf "ser: difference %.2f dB, limit 0.3 dB\n", d; \
	    exit d > 0.3 }' $(SER_DIR)/table.txt

.PHONY: paper edge qam

# Paper-mode flags in ACQ, outside continuous integration. The trace of a
# passing top_paper run is reused. Every symbol after the equalizer hold is
# recomputed in floating point from the Python model's bit-exact state before
# it, once that model has matched the trace on every symbol, and a flag outside
# the fixed-point bound that differs fails the target. The independent
# floating-point run is printed first and never fails the target.
PAPER_TRACE = $(BUILD_DIR)/top_paper/paper_ch00.txt
PAPER_READY = $(and $(wildcard $(PAPER_TRACE)),$(filter PASS,$(shell cat $(BUILD_DIR)/top_paper/status 2>/dev/null)))
PAPER_FLOAT = $(SER_FLOAT) --stim $(BUILD_DIR)/stim/paper --channel 0 --set loop_mode=0

paper: $(if $(PAPER_READY),,$(BUILD_DIR)/top_paper/status) $(BUILD_DIR)/stim/paper/done
	@[ "$$(cat $(BUILD_DIR)/top_paper/status)" = PASS ] || { echo "paper: top_paper failed"; exit 1; }
	@echo "paper: independent floating-point run, informative"
	@$(PAPER_FLOAT) --compare-flags $(PAPER_TRACE) --flag-count 2000
	@echo "paper: one-step comparison"
	@$(PAPER_FLOAT) --one-step $(PAPER_TRACE)

# Capture edge at 8 Msym/s in ACQ, AUTO and AUTO_GAIN1, and acquisition of
# 16- to 256-QAM, outside continuous integration. Every symbol is checked against
# the model, and OUTCOME lines give each channel's offset, mode and locks. A
# capture-edge channel whose state at the end differs from the outcome that
# the algorithm specification states for its mode fails the target.
EDGE_DIR = $(BUILD_DIR)/edge
QAM_DIR  = $(BUILD_DIR)/qam

edge: $(BUILD_DIR)/top_smoke/status $(BUILD_DIR)/stim/acq_edge8/done
	@failed=0; \
	for mode in acq auto auto_gain1; do \
	  mkdir -p $(EDGE_DIR)/$$mode; \
	  if $(call top_run,+test=edge +seed=18 +loop=$$mode +stim=$(BUILD_DIR)/stim/acq_edge8 \
	      +out=$(EDGE_DIR)/$$mode,$(EDGE_DIR)/run_$$mode.log); then \
	    grep '^OUTCOME' $(EDGE_DIR)/run_$$mode.log; \
	  else \
	    grep -E '^(OUTCOME|ACQFAIL|MISMATCH)' $(EDGE_DIR)/run_$$mode.log; \
	    tail -n 3 $(EDGE_DIR)/run_$$mode.log; \
	    failed=1; \
	  fi; \
	done; \
	if [ $$failed -eq 0 ]; then echo "edge: PASS"; else echo "edge: FAIL"; fi; \
	exit $$failed

# The other-constellation sets qam_set (16- and 64-QAM) and qam_set_hi (128-
# and 256-QAM) first, where each channel must lock within its budget with no
# plateau or timeout restart before it, then the documents' echo channel,
# the weakened echoes of acq_qam_mild and the per-channel settings of
# acq_qam_set, which are reported only
QAM_SETS  = $(basename $(notdir $(wildcard dv/tests/cases/qam_set.json dv/tests/cases/qam_set_hi.json)))
QAM_CASES = acq_qam acq_qam_mild acq_qam_set

qam: $(BUILD_DIR)/top_smoke/status $(foreach case,$(QAM_SETS) $(QAM_CASES),$(BUILD_DIR)/stim/$(case)/done)
	@[ -n "$(QAM_SETS)" ] || { echo "qam: no dv/tests/cases/qam_set.json"; exit 1; }
	@failed=0; \
	for set in $(QAM_SETS); do \
	  mkdir -p $(QAM_DIR)/$$set; \
	  if $(call top_run,+test=qam_set +seed=19 +stim=$(BUILD_DIR)/stim/$$set +out=$(QAM_DIR)/$$set \
	      +max_cycles=2500000,$(QAM_DIR)/run_$$set.log); then \
	    grep -E '^(OUTCOME|MEASURE ch[0-9]+ declaration)' $(QAM_DIR)/run_$$set.log; \
	    echo "qam: $$set: every channel locked within its budget"; \
	  else \
	    grep -E '^(OUTCOME|MEASURE ch[0-9]+ declaration|ACQFAIL|MISMATCH)' $(QAM_DIR)/run_$$set.log; \
	    tail -n 3 $(QAM_DIR)/run_$$set.log; \
	    echo "qam: $$set FAIL"; \
	    failed=1; \
	  fi; \
	done; \
	[ $$failed -eq 0 ]
	@for case in $(QAM_CASES); do \
	  mkdir -p $(QAM_DIR)/$$case; \
	  if ! { $(call top_run,+test=qam +seed=19 +stim=$(BUILD_DIR)/stim/$$case \
	      +out=$(QAM_DIR)/$$case,$(QAM_DIR)/run_$$case.log); }; then \
	    tail -n 20 $(QAM_DIR)/run_$$case.log; \
	    echo "qam: $$case FAIL"; \
	    exit 1; \
	  fi; \
	  echo "qam: $$case"; \
	  grep '^OUTCOME' $(QAM_DIR)/run_$$case.log; \
	done
	@echo "qam: every symbol matches the model"

# Enable refusals of single channels and of one write enabling several, with
# an ENABLE write in the first accepting cycle after reset
TESTS += top_enable_rules
top_enable_rules_ARGS := +test=enable_rules +seed=28 +stim=$(BUILD_DIR)/stim/mix16 \
  +out=$(BUILD_DIR)/top_enable_rules
$(BUILD_DIR)/top_enable_rules/status: $(BUILD_DIR)/top_smoke/status $(BUILD_DIR)/stim/mix16/done FORCE
	$(call top_traffic,top_enable_rules,enable_rules)

# Per-channel resets of a backlogged channel, the write swept over 66
# consecutive cycles after its pick, its registers read after each reset
TESTS += top_reset_sweep
top_reset_sweep_ARGS := +test=reset_sweep +seed=29 +stim=$(BUILD_DIR)/stim/mix16 \
  +out=$(BUILD_DIR)/top_reset_sweep
$(BUILD_DIR)/top_reset_sweep/status: $(BUILD_DIR)/top_smoke/status $(BUILD_DIR)/stim/mix16/done FORCE
	$(call top_traffic,top_reset_sweep,reset_sweep)

# Constrained-random scenarios, one test per seed, each drawing its channels,
# partitions, sink and events from the seed
RANDOM_SEEDS := 1 2 3 4 5 6

define top_random_test
TESTS += top_random_$(1)
top_random_$(1)_ARGS := +test=random +seed=$(1) +stim=$$(BUILD_DIR)/stim/rand16 \
  +out=$$(BUILD_DIR)/top_random_$(1)
$$(BUILD_DIR)/top_random_$(1)/status: $$(BUILD_DIR)/top_smoke/status $$(BUILD_DIR)/stim/rand16/done FORCE
	$$(call top_traffic,top_random_$(1),random)
endef
$(foreach seed,$(RANDOM_SEEDS),$(eval $(call top_random_test,$(seed))))

TESTS += top_global_reset
top_global_reset_ARGS := +test=global_reset +seed=9 +stim=$(BUILD_DIR)/stim/mix16 \
  +out=$(BUILD_DIR)/top_global_reset
$(BUILD_DIR)/top_global_reset/status: $(BUILD_DIR)/top_smoke/status $(BUILD_DIR)/stim/mix16/done FORCE
	$(call top_traffic,top_global_reset,global_reset)

TESTS += top_quotas_full
top_quotas_full_ARGS := +test=quotas_full +seed=10 +stim=$(BUILD_DIR)/stim/mix16 \
  +out=$(BUILD_DIR)/top_quotas_full
$(BUILD_DIR)/top_quotas_full/status: $(BUILD_DIR)/top_smoke/status $(BUILD_DIR)/stim/mix16/done FORCE
	$(call top_traffic,top_quotas_full,quotas_full)

# Random initial state in every test. Verilator's output is compiled file by
# file, without grouping, so that a mutant build misses the cache only on the
# files its change touches. Code that runs once, such as constructors and
# initial values, is compiled without optimization, and so is each test
# program's initial process (dv/top/sal_test_program.mk).
VERILATOR_TEST_FLAGS = --binary --timing --assert -Wall -j 4 --output-groups 0 --timescale 1ns/1ps \
  --x-assign unique --x-initial unique \
  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2 OBJCACHE=$(CCACHE) -f $(CURDIR)/dv/top/sal_test_program.mk" \
  $(LINT_VLT)
SIM_FLAGS = +verilator+rand+reset+2 +verilator+seed+1

# Tests that fail on a known issue of the README. They run and report like
# every other test, and their failure is printed but does not fail the target.
KNOWN_FAILING := top_false_acq top_declare_gain1 top_acq_lag72 top_mode_change top_search_stale top_mirror

# The top-level builds take longest, so they are started first. Make starts
# a target whose prerequisites were still running only after every other
# ready target, so the other tests wait for the stimulus of the first ones.
TESTS_FIRST = $(filter top_smoke top_mix16_asap7 regs_map,$(TESTS))
STIM_FIRST  = $(if $(filter top_smoke,$(TESTS)),smoke) $(if $(filter top_mix16_asap7,$(TESTS)),mix16)

$(foreach test,$(filter-out $(TESTS_FIRST),$(TESTS)),$(BUILD_DIR)/$(test)/status): \
  | $(foreach case,$(STIM_FIRST),$(BUILD_DIR)/stim/$(case)/done)

test: $(foreach test,$(TESTS_FIRST) $(filter-out $(TESTS_FIRST),$(TESTS)),$(BUILD_DIR)/$(test)/status)
	@passed=0; failed=0; known=0; \
	for test in $(TESTS); do \
	  if [ "$$(cat $(BUILD_DIR)/$$test/status)" = PASS ]; then \
	    passed=$$((passed + 1)); \
	  elif echo " $(KNOWN_FAILING) " | grep -q " $$test "; then \
	    known=$$((known + 1)); \
	    echo "KNOWN FAIL $$test: $(BUILD_DIR)/$$test/run.log (README, known issues)"; \
	  else \
	    failed=$$((failed + 1)); \
	    echo "FAIL $$test: $(BUILD_DIR)/$$test/build.log run.log"; \
	  fi; \
	done; \
	echo "test: $$passed passed, $$failed failed, $$known known failures"; \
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
# Coverage
# ============================================================================
# COVERAGE=1 builds the tests with line, branch and cover-point coverage, and
# each run writes its own data file. Testbench and model code is left out,
# because its instrumented tasks make single functions too large to compile.
# The coverage target runs COV_TESTS that way in $(BUILD_DIR)/coverage and
# checks the merged data.
COV_DIR   = $(BUILD_DIR)/coverage
# Known failures stop on their first failed check before the data is written.
COV_TESTS = $(filter-out model_check top_solo $(KNOWN_FAILING),$(TESTS))

ifdef COVERAGE
VERILATOR_TEST_FLAGS += --coverage-line --coverage-user -DSAL_COVER +incdir+dv/coverage \
  dv/coverage/sal_coverage.vlt
SIM_FLAGS            += +verilator+coverage+file+$(@D)/coverage.dat
endif

coverage:
	@rm -f $(foreach test,$(COV_TESTS),$(COV_DIR)/$(test)/coverage.dat)
	@$(MAKE) --no-print-directory COVERAGE=1 BUILD_DIR=$(COV_DIR) TESTS="$(COV_TESTS)" test; \
	status=$$?; \
	python3 dv/coverage/sal_coverage.py --build $(COV_DIR) --tests "$(COV_TESTS)" \
	  --sources $(RTL_F) $(ASAP7_F) --exclusions dv/coverage/exclusions.txt || status=1; \
	exit $$status

# ============================================================================
# Mutants
# ============================================================================
# Every row of the mutant table that names a test is applied to its own copy
# of rtl/ and run against that test, which must fail on it.
MUTANT_TABLE = dv/mutants/mutants.tsv

MUTANT_JOBS ?= 4

# The mutants start after their tests have run on the unchanged RTL, which
# fills the compiler cache with every file that a mutant leaves as it was.
MUTANT_TESTS = $(sort $(shell awk -F'\t' '$$1 ~ /^[0-9]+$$/ && $$7 != "tbd" && $$7 !~ /^waived/ { print $$7 }' \
  $(MUTANT_TABLE) 2> /dev/null))

mutants: $(foreach test,$(filter $(TESTS),$(MUTANT_TESTS)),$(BUILD_DIR)/$(test)/status)
	@test -f $(MUTANT_TABLE) || { echo "mutants: no $(MUTANT_TABLE)"; exit 1; }
	@mkdir -p $(BUILD_DIR)/mutants
	@awk -F'\t' '$$1 ~ /^[0-9]+$$/ && $$7 != "tbd" && $$7 !~ /^waived/ { print $$1 }' $(MUTANT_TABLE) \
	  | xargs -P $(MUTANT_JOBS) -I {} sh -c \
	    'echo "[mutant] {}: $$(BUILD_DIR=$(BUILD_DIR) dv/mutants/sal_mutants.sh run {})"' \
	  | tee $(BUILD_DIR)/mutants/results.txt
	@run=$$(grep -c '^\[mutant\]' $(BUILD_DIR)/mutants/results.txt); \
	killed=$$(grep -c ': killed$$' $(BUILD_DIR)/mutants/results.txt); \
	waived=$$(awk -F'\t' '$$1 ~ /^[0-9]+$$/ && $$7 ~ /^waived/' $(MUTANT_TABLE) | wc -l); \
	echo "mutants: $$killed killed, $$((run - killed)) not killed, $$run run, $$waived waived"; \
	[ $$run -gt 0 ] && [ $$killed -eq $$run ]

# ============================================================================
# Formal
# ============================================================================
# SymbiYosys proves the scheduler wait bound, its overtake bound and context
# ownership at four channels, on a copy of sal_pkg with NUM_CHANNELS reduced.
# Each job has prove and cover tasks, and fails unless every task passes.
FORMAL_DIR  = $(BUILD_DIR)/formal
FORMAL_JOBS = sched_wait sched_fair ctx_owner

formal:
	@mkdir -p $(FORMAL_DIR)
	sed 's/NUM_CHANNELS = 16;/NUM_CHANNELS = 4;/' rtl/sal_pkg.sv > $(FORMAL_DIR)/sal_pkg.sv
	@grep -q 'NUM_CHANNELS = 4;' $(FORMAL_DIR)/sal_pkg.sv || { echo "formal: package not reduced"; exit 1; }
	@failed=0; \
	for job in $(FORMAL_JOBS); do \
	  echo "[formal] $$job"; \
	  if SAL_FORMAL_PKG=$(abspath $(FORMAL_DIR))/sal_pkg.sv $(SBY) -f -j 2 \
	      --prefix $(FORMAL_DIR)/$$job dv/formal/$$job.sby > $(FORMAL_DIR)/$$job.log 2>&1; then \
	    echo "[formal] $$job: PASS"; \
	  else \
	    grep -E 'summary|DONE' $(FORMAL_DIR)/$$job.log | tail -n 20; \
	    echo "[formal] $$job: FAIL"; \
	    failed=1; \
	  fi; \
	done; \
	[ $$failed -eq 0 ]

# ============================================================================
# Synthesis
# ============================================================================
# The flow in FLOW_HOME builds into $(BUILD_DIR)/syn, then syn/report.tcl
# times the netlist at the slow corner.
SYN_CORES ?= 2
SYN_FLOW   = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(abspath $(BUILD_DIR))/syn NUM_CORES=$(SYN_CORES)

synth:
	$(SYN_FLOW) synth
	$(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/report.tcl RUN_LOG_NAME_STEM=1_3_report

# ============================================================================
# Netlist simulation
# ============================================================================
# netlist-x and netlist-test run the netlist that synth leaves in NETLIST in
# Icarus Verilog, on the ASAP7 cell models. netlist-x starts it from X and
# checks that the control outputs are known after reset. netlist-test replays the samples of
# the netlist case on two channels and compares every m_axis beat with the
# symbols of the Python model (sal_model_ref.py), channel by channel.
# netlist-rtl runs the same testbench and vectors on the RTL in Verilator, so
# a netlist failure can be told from a vector or testbench fault.
# Verilator is not used on the netlist because it inlines the cell instances
# of the flat netlist in a time that grows faster than their number.
NETLIST     ?= $(BUILD_DIR)/syn/results/asap7/sal_demod/base/1_2_yosys.v
NETLIST_DIR  = $(BUILD_DIR)/netlist
NETLIST_VEC  = $(NETLIST_DIR)/vectors
IVERILOG    ?= iverilog
VVP         ?= vvp

ASAP7_PLATFORM = $(FLOW_HOME)/platforms/asap7
ASAP7_CELLS    = $(wildcard $(ASAP7_PLATFORM)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(ASAP7_PLATFORM)/verilog/stdcell/empty.v
ASAP7_MODELS   = $(shell sed -n 's:^\(rtl/.*\.sv\)$$:\1:p' $(ASAP7_F))

# Passes on exit status zero with PASS as the last line of the log $(1),
# simulator notes aside
netlist_verdict = grep -E '^(ERROR|MEASURE|FAIL)' $(1); \
  if [ $$status -eq 0 ] && [ "$$(grep -v -e ': \$$finish called' -e '^- ' $(1) | tail -n 1)" = PASS ]; then \
    echo "[netlist] $(2): PASS"; \
  else \
    echo "[netlist] $(2): FAIL"; exit 1; \
  fi

.PHONY: netlist-x netlist-test netlist-rtl netlist-check

netlist-check:
	@test -f $(NETLIST) || { echo "netlist: no netlist at $(NETLIST), run make synth"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "netlist: FLOW_HOME is not set"; exit 1; }
	@test -f $(ASAP7_PLATFORM)/verilog/stdcell/empty.v || { echo "netlist: no ASAP7 cell models"; exit 1; }
	@mkdir -p $(NETLIST_DIR)
	@ln -sf $(abspath $(NETLIST)) $(NETLIST_DIR)/sal_demod_netlist.v

netlist-x: netlist-check
	@mkdir -p $(NETLIST_DIR)/x
	@echo "[netlist] x: build"
	@$(IVERILOG) -g2012 -I dv/netlist -o $(NETLIST_DIR)/x/sim -s tb_sal_netlist_x \
	  dv/netlist/tb_sal_netlist_x.sv $(NETLIST_DIR)/sal_demod_netlist.v $(ASAP7_MODELS) $(ASAP7_CELLS) \
	  > $(NETLIST_DIR)/x/build.log 2>&1 || { tail -n 20 $(NETLIST_DIR)/x/build.log; exit 1; }
	@echo "[netlist] x: run"
	@$(VVP) -n $(NETLIST_DIR)/x/sim > $(NETLIST_DIR)/x/run.log 2>&1; status=$$?; \
	$(call netlist_verdict,$(NETLIST_DIR)/x/run.log,x)

$(NETLIST_VEC)/done: $(BUILD_DIR)/stim/netlist/done dv/netlist/sal_netlist_vectors.py \
  dv/model/sal_model_ref.py
	@mkdir -p $(@D)
	python3 dv/netlist/sal_netlist_vectors.py --stim $(BUILD_DIR)/stim/netlist --out $(@D) \
	  > $(@D)/generate.log
	@touch $@

netlist-test: netlist-check $(NETLIST_VEC)/done
	@mkdir -p $(NETLIST_DIR)/smoke
	@echo "[netlist] smoke: build"
	@$(IVERILOG) -g2012 -I dv/netlist -o $(NETLIST_DIR)/smoke/sim -s tb_sal_netlist_smoke \
	  dv/netlist/tb_sal_netlist_smoke.sv $(NETLIST_DIR)/sal_demod_netlist.v $(ASAP7_MODELS) \
	  $(ASAP7_CELLS) > $(NETLIST_DIR)/smoke/build.log 2>&1 \
	  || { tail -n 20 $(NETLIST_DIR)/smoke/build.log; exit 1; }
	@echo "[netlist] smoke: run"
	@$(VVP) -n $(NETLIST_DIR)/smoke/sim +vectors=$(NETLIST_VEC) > $(NETLIST_DIR)/smoke/run.log 2>&1; \
	status=$$?; $(call netlist_verdict,$(NETLIST_DIR)/smoke/run.log,smoke)

netlist-rtl: $(NETLIST_VEC)/done
	@mkdir -p $(NETLIST_DIR)/rtl
	@echo "[netlist] rtl: build"
	@$(VERILATOR) $(VERILATOR_TEST_FLAGS) --Mdir $(NETLIST_DIR)/rtl/obj -o sim \
	  --top-module tb_sal_netlist_smoke +incdir+dv/netlist $(call file_args,$(RTL_F)) \
	  dv/netlist/tb_sal_netlist_smoke.sv \
	  > $(NETLIST_DIR)/rtl/build.log 2>&1 || { tail -n 20 $(NETLIST_DIR)/rtl/build.log; exit 1; }
	@echo "[netlist] rtl: run"
	@$(NETLIST_DIR)/rtl/obj/sim $(SIM_FLAGS) +vectors=$(NETLIST_VEC) > $(NETLIST_DIR)/rtl/run.log 2>&1; \
	status=$$?; $(call netlist_verdict,$(NETLIST_DIR)/rtl/run.log,rtl)

# ============================================================================
# Layout
# ============================================================================
# The flow lays out SAL_UNIT, the block or one of its units, in
# $(BUILD_DIR)/pnr, then syn/pnr_report.tcl checks the routed result and fails
# on any timing, routing or DRC miss.
SAL_UNIT  ?= sal_demod
PNR_CORES ?= 2
PNR_FLOW   = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(abspath $(BUILD_DIR))/pnr SAL_UNIT=$(SAL_UNIT) NUM_CORES=$(PNR_CORES)

pnr:
	$(PNR_FLOW) finish
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=6_pnr_report

# ============================================================================
# Formatting
# ============================================================================
format:
	$(VERIBLE_FORMAT) --inplace $(SV_SOURCES)

format-check:
	$(VERIBLE_FORMAT) --verify --inplace $(SV_SOURCES)

clean:
	rm -rf $(BUILD_DIR)
