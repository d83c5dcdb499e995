SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := all

FILELIST ?= rtl/atd.f
WAIVERS := rtl/lint/verilator.vlt
BUILD := build

# shipped builds of atd_top, each a name and its parameter overrides
TOP ?= atd_top
SHIPPED := default engines1
default_PARAMS :=
engines1_PARAMS := NUM_ENGINES=1

# any other top is checked once, with PARAMS as its overrides
ifeq ($(TOP),atd_top)
BUILDS := $(SHIPPED)
else
BUILDS := custom
custom_PARAMS := $(PARAMS)
endif

params = $($(1)_PARAMS)
out = $(BUILD)/$(2)/$(TOP)-$(1)

SLANG_FLAGS := -q -Wunassigned-variable -Wundriven-port -Winferred-latch -Werror
LATCHES := t:$$dlatch t:$$adlatch t:$$sr t:$$dlatchsr

# tests
SEED ?= 1
JOBS ?= $(shell nproc)
PYTEST := python3 -m pytest -n auto --maxprocesses=$(JOBS) -p no:cacheprovider -ra $(PYTEST_ARGS)
export COCOTB_RANDOM_SEED := $(SEED)
export PYTHONHASHSEED := 0
export PYTHONDONTWRITEBYTECODE := 1
export PYTHONPATH := $(CURDIR)

.PHONY: all lint elab test unit accuracy clean

all: lint elab test

lint: $(addprefix lint-,$(BUILDS))

elab: $(addprefix elab-,$(BUILDS))

lint-%:
	@mkdir -p $(call out,$*,lint)
	verilator --lint-only -Wall --top-module $(TOP) $(addprefix -G,$(call params,$*)) \
	  -f $(FILELIST) $(WAIVERS) 2>&1 | tee $(call out,$*,lint)/verilator.log
	slang $(SLANG_FLAGS) --top $(TOP) $(foreach p,$(call params,$*),-G $(p)) \
	  -f $(FILELIST) 2>&1 | tee $(call out,$*,lint)/slang.log

# read_slang ties undriven signals to x without a word, so slang also runs on its own
# to report them
elab_script = read_slang -D SYNTHESIS --top $(TOP) $(foreach p,$(call params,$(1)),-G $(p)) -f $(FILELIST); \
  hierarchy -check -top $(TOP); proc; flatten; check -assert; select -assert-none $(LATCHES)

# slang ignores a -G name that matches no parameter, so each build is linted first
elab-%: lint-%
	@mkdir -p $(call out,$*,elab)
	TMPDIR=/tmp yosys -q -l $(call out,$*,elab)/yosys.log -p '$(call elab_script,$*)'
	slang $(SLANG_FLAGS) -D SYNTHESIS --top $(TOP) $(foreach p,$(call params,$*),-G $(p)) \
	  -f $(FILELIST) 2>&1 | tee $(call out,$*,elab)/slang.log

test:
	$(PYTEST) dv

unit:
	$(PYTEST) dv/tests/unit

accuracy:
	python3 dv/accuracy/accuracy.py --jobs 6 --report $(BUILD)/accuracy/report.txt

# synthesis and slow-corner timing on asap7 through the stock OpenROAD flow
SYNTH_DESIGN ?= atd_top
ORFS = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(CURDIR)/$(BUILD)/synth DESIGN_NAME=$(SYNTH_DESIGN)

.PHONY: synth
synth:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point at OpenROAD-flow-scripts/flow))
	TMPDIR=/tmp $(ORFS) synth
	$(ORFS) run RUN_SCRIPT=$(CURDIR)/syn/synth_timing.tcl RUN_LOG_NAME_STEM=1_3_synth_timing \
	  OPENROAD_EXE=$$(command -v sta)

clean:
	rm -rf $(BUILD)
