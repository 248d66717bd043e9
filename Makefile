# snap-select and its companion blocks: lint, test and elab run in CI; synth
# times every block's tops for ASAP7.
SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

PYTHON ?= python3
JOBS ?= auto
BUILD ?= build

# Every block: rtl/<block>/<block>.f (synthesizable sources), <block>_checkers.f
# (bound checkers), <block>_waivers.vlt (Verilator waivers), its test wrappers
# tb/<block>/*.sv, its top modules and the parameter sets that lint and elab
# check each top at: the defaults and each end of every range.
BLOCKS := snap_select tdm_port wclk_lock

snap_select_TOPS := snap_select
snap_select_PARAM_SETS := \
  N_INPUTS=8,N_OUTPUTS=16,SAMPLE_W=24,XFADE_LEN=64,AXI_DATA_W=32,AXI_ADDR_W=32 \
  N_INPUTS=2,N_OUTPUTS=1,SAMPLE_W=16,XFADE_LEN=1,AXI_DATA_W=32,AXI_ADDR_W=16,AXI_ID_W=1 \
  N_INPUTS=8,N_OUTPUTS=32,SAMPLE_W=32,XFADE_LEN=256,AXI_DATA_W=64,AXI_ADDR_W=64,AXI_ID_W=8 \
  N_INPUTS=3,N_OUTPUTS=5,SAMPLE_W=20,XFADE_LEN=2,AXI_DATA_W=64,AXI_ADDR_W=32,AXI_ID_W=3

# tdm_port: two tops of the same parameters, N_CH and SAMPLE_W.
tdm_port_TOPS := tdm_rx tdm_tx
tdm_port_PARAM_SETS := N_CH=8,SAMPLE_W=24 N_CH=1,SAMPLE_W=16 N_CH=32,SAMPLE_W=32 N_CH=5,SAMPLE_W=20

# wclk_lock: CLK_FREQ_HZ, NOMINAL_RATE_HZ, LOCK_COUNT, LOSS_COUNT, TOLERANCE,
# GLITCH_LEN, PERIOD_W: the defaults, every lower end, every upper end, the
# narrowest PERIOD_W at the fastest clock, the fastest clock that 16 bits hold.
wclk_lock_TOPS := wclk_lock
wclk_lock_PARAM_SETS := \
  CLK_FREQ_HZ=300000000,NOMINAL_RATE_HZ=48000,LOCK_COUNT=8,LOSS_COUNT=2,TOLERANCE=8,GLITCH_LEN=4,PERIOD_W=16 \
  CLK_FREQ_HZ=50000000,NOMINAL_RATE_HZ=8000,LOCK_COUNT=1,LOSS_COUNT=1,TOLERANCE=1,GLITCH_LEN=1,PERIOD_W=16 \
  CLK_FREQ_HZ=600000000,NOMINAL_RATE_HZ=192000,LOCK_COUNT=255,LOSS_COUNT=16,TOLERANCE=128,GLITCH_LEN=16,PERIOD_W=24 \
  CLK_FREQ_HZ=600000000,NOMINAL_RATE_HZ=44100,LOCK_COUNT=2,LOSS_COUNT=3,TOLERANCE=127,GLITCH_LEN=2,PERIOD_W=17 \
  CLK_FREQ_HZ=524000000,NOMINAL_RATE_HZ=176400,LOCK_COUNT=255,LOSS_COUNT=1,TOLERANCE=64,GLITCH_LEN=8,PERIOD_W=16

# Test wrappers: <wrapper>_PARAM_SETS, the sets that lint checks a wrapper at:
# its defaults, the lower and upper ends of its parameters' ranges and the
# sets its tests build. A wrapper without a list is checked at its defaults.
tb_snap_select_cascade_PARAM_SETS := \
  N_INPUTS=8,N_OUTPUTS=16,SAMPLE_W=24,XFADE_LEN=64,AXI_DATA_W=32,AXI_ADDR_W=32,AXI_ID_W=1 \
  N_INPUTS=2,N_OUTPUTS=1,SAMPLE_W=16,XFADE_LEN=1,AXI_DATA_W=32,AXI_ADDR_W=16,AXI_ID_W=1 \
  N_INPUTS=8,N_OUTPUTS=32,SAMPLE_W=32,XFADE_LEN=256,AXI_DATA_W=64,AXI_ADDR_W=64,AXI_ID_W=8
tb_ss_mix_bank_PARAM_SETS := \
  N_INPUTS=8,N_OUTPUTS=16,SAMPLE_W=24,XFADE_LEN=64 \
  N_INPUTS=2,N_OUTPUTS=1,SAMPLE_W=16,XFADE_LEN=1 \
  N_INPUTS=8,N_OUTPUTS=32,SAMPLE_W=32,XFADE_LEN=256 \
  N_INPUTS=2,N_OUTPUTS=1,SAMPLE_W=16,XFADE_LEN=4 \
  N_INPUTS=8,N_OUTPUTS=32,SAMPLE_W=32,XFADE_LEN=1 \
  N_INPUTS=3,N_OUTPUTS=5,SAMPLE_W=20,XFADE_LEN=256
tb_ss_salvo_fetch_PARAM_SETS := \
  N_INPUTS=8,N_OUTPUTS=16,AXI_DATA_W=32,AXI_ADDR_W=32,AXI_ID_W=1 \
  N_INPUTS=2,N_OUTPUTS=1,AXI_DATA_W=32,AXI_ADDR_W=16,AXI_ID_W=1 \
  N_INPUTS=8,N_OUTPUTS=32,AXI_DATA_W=64,AXI_ADDR_W=64,AXI_ID_W=8 \
  N_INPUTS=8,N_OUTPUTS=1,AXI_DATA_W=32,AXI_ADDR_W=32,AXI_ID_W=1 \
  N_INPUTS=8,N_OUTPUTS=1,AXI_DATA_W=64,AXI_ADDR_W=32,AXI_ID_W=1 \
  N_INPUTS=8,N_OUTPUTS=32,AXI_DATA_W=64,AXI_ADDR_W=32,AXI_ID_W=1 \
  N_INPUTS=2,N_OUTPUTS=16,AXI_DATA_W=32,AXI_ADDR_W=32,AXI_ID_W=1 \
  N_INPUTS=5,N_OUTPUTS=13,AXI_DATA_W=64,AXI_ADDR_W=16,AXI_ID_W=4
tb_ss_salvo_tables_PARAM_SETS := N_OUTPUTS=16,AXI_DATA_W=32 N_OUTPUTS=1,AXI_DATA_W=32 \
  N_OUTPUTS=32,AXI_DATA_W=64 N_OUTPUTS=13,AXI_DATA_W=64 N_OUTPUTS=5,AXI_DATA_W=32
tb_ss_xfade_ctrl_PARAM_SETS := N_OUTPUTS=16,XFADE_LEN=64 N_OUTPUTS=1,XFADE_LEN=1 \
  N_OUTPUTS=32,XFADE_LEN=256 N_OUTPUTS=4,XFADE_LEN=1 N_OUTPUTS=32,XFADE_LEN=2 \
  N_OUTPUTS=4,XFADE_LEN=4 N_OUTPUTS=1,XFADE_LEN=8 N_OUTPUTS=3,XFADE_LEN=256
tb_tdm_loopback_PARAM_SETS := $(tdm_port_PARAM_SETS)
tb_tdm_framer_PARAM_SETS := N_CH=8 N_CH=32 N_CH=5 N_CH=1
tb_tdm_frontend_PARAM_SETS := LINES=2 LINES=1

filelist = $(shell grep -v -e '^[[:space:]]*$$' -e '^[[:space:]]*//' $(1))
rtl_of = $(call filelist,rtl/$(1)/$(1).f)
checkers_of = $(call filelist,rtl/$(1)/$(1)_checkers.f)
wrappers_of = $(wildcard tb/$(1)/*.sv)
# Testbench models of RTL modules, which a test builds in place of the RTL one.
models_of = $(wildcard tb/$(1)/models/*.sv)
SV_FILES := $(sort $(foreach block,$(BLOCKS),$(call rtl_of,$(block)) $(call checkers_of,$(block)) \
  $(call wrappers_of,$(block)) $(call models_of,$(block)) $(wildcard tb/$(block)/formal/*.sv)))

.PHONY: all setup lint test elab synth pnr formal gls mutants coverage clean

all: lint test elab

setup:
	$(PYTHON) -m pip install --quiet -r requirements.txt

# Every check runs even after one has failed, so that one pass lists all findings.
# Each top is checked at its block's sets, each test wrapper at its own (a -G
# for a parameter a wrapper does not have is an error in Verilator).
# slang at a top also reports unused package constants, which the Verilator
# waivers let pass for the unit wrappers. Verible's --verify exits 0 on a file
# it cannot parse, so any message from it fails the check.
lint:
	@failed=0; \
	$(foreach block,$(BLOCKS), \
	rtl="$(call rtl_of,$(block)) $(call checkers_of,$(block))"; \
	waivers=rtl/$(block)/$(block)_waivers.vlt; \
	for top in $($(block)_TOPS); do \
	  for set in $($(block)_PARAM_SETS); do \
	    echo "verilator -Wall, slang: $$top $$set"; \
	    verilator --lint-only --quiet -Wall --top-module $$top $$waivers $$rtl \
	      $$(tr ',' '\n' <<< "$$set" | sed 's/^/-G/') || failed=$$((failed + 1)); \
	    slang --quiet -Werror -Wunused-package-parameter --top $$top $$rtl \
	      $$(tr ',' '\n' <<< "$$set" | sed 's/^/-G /') || failed=$$((failed + 1)); \
	  done; \
	done; \
	$(foreach wrapper,$(call wrappers_of,$(block)), \
	top=$(basename $(notdir $(wrapper))); \
	for set in $(or $($(basename $(notdir $(wrapper)))_PARAM_SETS),defaults); do \
	  label=$$top; verilator_set=""; slang_set=""; \
	  if [ $$set != defaults ]; then \
	    label="$$top $$set"; \
	    verilator_set=$$(tr ',' '\n' <<< "$$set" | sed 's/^/-G/'); \
	    slang_set=$$(tr ',' '\n' <<< "$$set" | sed 's/^/-G /'); \
	  fi; \
	  echo "verilator -Wall, slang: $$label"; \
	  verilator --lint-only --quiet -Wall --top-module $$top $$waivers $$rtl $(wrapper) \
	    $$verilator_set || failed=$$((failed + 1)); \
	  slang --quiet -Werror --top $$top $$rtl $(wrapper) $$slang_set || failed=$$((failed + 1)); \
	done;)) \
	$(foreach model,$(foreach block,$(BLOCKS),$(call models_of,$(block))), \
	top=$$(sed -nE 's/^module ([A-Za-z0-9_]+).*/\1/p' $(model) | head -n 1); \
	echo "verilator -Wall, slang: $(model) ($$top)"; \
	verilator --lint-only --quiet -Wall --top-module $$top $(model) || failed=$$((failed + 1)); \
	slang --quiet -Werror --top $$top $(model) || failed=$$((failed + 1));) \
	echo "verible-verilog-format --verify: $(words $(SV_FILES)) files"; \
	for file in $(SV_FILES); do \
	  status=0; \
	  message=$$(verible-verilog-format --verify $$file 2>&1 > /dev/null) || status=$$?; \
	  if [ $$status -ne 0 ] || [ -n "$$message" ]; then \
	    echo "$${message:-$$file: verible-verilog-format failed}"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	if [ $$failed -ne 0 ]; then echo "lint: FAILED, $$failed checks"; exit 1; fi
	@echo "lint: passed"

# Verilator's runtime objects are the same in every test build: ccache compiles them once.
test: export OBJCACHE := $(shell command -v ccache)
test: export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
test:
	$(PYTHON) -m pytest -n $(JOBS) --dist load --junitxml=$(BUILD)/test-results.xml tb

# flow/elab_check.sh checks each top at each parameter set: any latch,
# combinational loop, undriven (read or not), multiply driven or tristate net,
# or asynchronous set, reset or load fails; the first failure stops the target.
elab:
	@$(foreach block,$(BLOCKS), \
	for top in $($(block)_TOPS); do \
	  for set in $($(block)_PARAM_SETS); do \
	    ELAB_DIR=$(BUILD)/elab bash flow/elab_check.sh $$top $$set $(call rtl_of,$(block)); \
	  done; \
	done;)
	@echo "elab: passed"

# ASAP7 synthesis with the OpenROAD flow scripts and OpenSTA setup timing at
# the slow corner, every top at its parameter sets (SYNTH_RUNS to choose some).
# Outside CI; the flow's files go to SYNTH_WORK_HOME, by default $(BUILD)/synth.
SYNTH_RUNS ?=
synth:
	SYNTH_WORK_HOME=$${SYNTH_WORK_HOME:-$(BUILD)/synth} bash flow/synth.sh $(SYNTH_RUNS)

# ASAP7 layout of a block's top with the OpenROAD flow scripts, synthesis
# through the final report, checked by flow/pnr_report.tcl; outside CI.
# PNR_RUNS chooses the runs: snap_select_default (the default),
# snap_select_two, snap_select_small, tdm_rx_default, tdm_tx_default,
# wclk_lock_default; the flow's files go to PNR_WORK_HOME, by default
# $(BUILD)/pnr.
PNR_RUNS ?=
pnr:
	PNR_WORK_HOME=$${PNR_WORK_HOME:-$(BUILD)/pnr} bash flow/pnr.sh $(PNR_RUNS)

# SymbiYosys proofs of every block's tb/<block>/formal folder: snap_select's
# take control, salvo fetch and crossfade control, wclk_lock's state machine
# and ticks, tdm_port's receiver and transmitter; outside CI.
formal:
	BUILD=$(BUILD) bash tb/common/run_formal.sh $(wildcard $(foreach block,$(BLOCKS),tb/$(block)/formal))

# Gate-level simulation of snap_select on Icarus with the ASAP7 cell models,
# from x, under cocotb; synthesizes at the defaults first unless GLS_NETLIST
# names a netlist of the same top. Outside CI.
gls:
	BUILD=$(BUILD) PYTHON=$(PYTHON) bash tb/snap_select/gls/run_gls.sh

# Code and functional coverage of every block: each block's whole suite in
# coverage mode, merged per block; the report per unit, the points not hit and
# the bins of the block's cover modules in $(BUILD)/coverage_report/<block>.
# Outside CI.
coverage:
	BUILD=$(BUILD) JOBS=$(JOBS) PYTHON=$(PYTHON) bash tb/common/run_coverage.sh $(BLOCKS)

# Mutation testing of every block with a table tests/cases/<block>_mutants.tsv
# (MUTANT_BLOCKS to choose some): each one-line fault, located by its text, on
# a copy of the RTL against its test, three at once; outside CI. MUTANT_CHECK=1
# only checks that every row changes its one line and names a test.
MUTANT_BLOCKS ?=
MUTANT_CHECK ?=
mutants:
	BUILD=$(BUILD) PYTHON=$(PYTHON) bash tb/common/run_mutants.sh $(if $(MUTANT_CHECK),--check) $(MUTANT_BLOCKS)

clean:
	rm -rf $(BUILD)
