# snap-select: lint, test and elab run in CI; synth times the block for ASAP7.
SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

PYTHON ?= python3
JOBS ?= auto
BUILD ?= build

RTL_LIST := rtl/snap_select/snap_select.f
CHECKER_LIST := rtl/snap_select/snap_select_checkers.f
RTL := $(shell grep -v '^[[:space:]]*$$' $(RTL_LIST))
CHECKERS := $(shell grep -v '^[[:space:]]*$$' $(CHECKER_LIST))
TB_SV := $(wildcard tb/snap_select/*.sv)
SV_FILES := $(RTL) $(CHECKERS) $(TB_SV)
VERILATOR_WAIVERS := rtl/snap_select/snap_select_waivers.vlt

# Parameter sets that lint and elab check the top at: the defaults and each end of every range.
PARAM_SETS := \
  N_INPUTS=8,N_OUTPUTS=16,SAMPLE_W=24,XFADE_LEN=64,AXI_DATA_W=32,AXI_ADDR_W=32 \
  N_INPUTS=2,N_OUTPUTS=1,SAMPLE_W=16,XFADE_LEN=1,AXI_DATA_W=32,AXI_ADDR_W=16 \
  N_INPUTS=8,N_OUTPUTS=32,SAMPLE_W=32,XFADE_LEN=256,AXI_DATA_W=64,AXI_ADDR_W=64 \
  N_INPUTS=3,N_OUTPUTS=5,SAMPLE_W=20,XFADE_LEN=2,AXI_DATA_W=64,AXI_ADDR_W=32

.PHONY: all setup lint test elab synth clean

all: lint test elab

setup:
	$(PYTHON) -m pip install --quiet -r requirements.txt

lint:
	@for set in $(PARAM_SETS); do \
	  gen=$$(tr ',' '\n' <<< "$$set" | sed 's/^/-G/' | tr '\n' ' '); \
	  echo "verilator -Wall: $$set"; \
	  verilator --lint-only -Wall --top-module snap_select $(VERILATOR_WAIVERS) \
	    $(RTL) $(CHECKERS) $$gen; \
	  echo "slang: $$set"; \
	  slang --quiet --top snap_select $(RTL) $(CHECKERS) $$(sed 's/-G/-G /g' <<< "$$gen"); \
	done
	@for wrapper in $(TB_SV); do \
	  top=$$(basename $$wrapper .sv); \
	  echo "verilator -Wall: $$top"; \
	  verilator --lint-only -Wall --top-module $$top $(VERILATOR_WAIVERS) $(RTL) $(CHECKERS) $$wrapper; \
	done
	@echo "verible-verilog-format --verify: $(words $(SV_FILES)) files"
	@verible-verilog-format --verify $(SV_FILES)
	@echo "lint: passed"

test:
	$(PYTHON) -m pytest -n $(JOBS) --dist loadfile --junitxml=$(BUILD)/test-results.xml tb

elab:
	@mkdir -p $(BUILD)/elab
	@for set in $(PARAM_SETS); do \
	  gen=$$(tr ',' '\n' <<< "$$set" | sed 's/^/-G /' | tr '\n' ' '); \
	  echo "yosys read_slang: $$set"; \
	  log=$(BUILD)/elab/$$(tr ',=' '__' <<< "$$set").log; \
	  if ! yosys -q -l $$log -p "read_slang --top snap_select $$gen $(RTL); \
	      hierarchy -check -top snap_select; proc; \
	      select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	      flatten; opt_clean; check -assert" > /dev/null; then \
	    tail -n 30 $$log; echo "elab: FAILED at $$set"; exit 1; \
	  fi; \
	done
	@echo "elab: passed"

-include flow/snap_select/synth.mk

clean:
	rm -rf $(BUILD)
