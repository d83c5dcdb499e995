SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := all

FILELIST ?= rtl/atd.f
WAIVERS := rtl/lint/verilator.vlt
BUILD := build

# shipped builds of atd_top, each a name and its parameter overrides
TOP ?= atd_top
SHIPPED := default engines1 engines1-w64-l7 engines2-w16-l5 engines4-w48-l6 engines8-w64-l5 engines4-w32-l8
default_PARAMS :=
engines1_PARAMS := NUM_ENGINES=1
engines1-w64-l7_PARAMS := NUM_ENGINES=1 WINDOW_LEN=64 LLR_WIDTH=7 MAX_BLOCK_LEN=1024
engines2-w16-l5_PARAMS := NUM_ENGINES=2 WINDOW_LEN=16 LLR_WIDTH=5 MAX_BLOCK_LEN=1024
engines4-w48-l6_PARAMS := NUM_ENGINES=4 WINDOW_LEN=48 LLR_WIDTH=6 MAX_BLOCK_LEN=1024
engines8-w64-l5_PARAMS := NUM_ENGINES=8 WINDOW_LEN=64 LLR_WIDTH=5 MAX_BLOCK_LEN=1024
engines4-w32-l8_PARAMS := NUM_ENGINES=4 WINDOW_LEN=32 LLR_WIDTH=8 MAX_BLOCK_LEN=2048

# shipped builds of the ldpc decoder's top, linted and elaborated with the turbo decoder's
LDPC_FILELIST := rtl/atd_ldpc.f
LDPC_WAIVERS := rtl/lint/ldpc.vlt
LDPC_SHIPPED := default lanes32-l5 lanes64-l6 lanes128-l7
ldpc-default_PARAMS :=
ldpc-lanes32-l5_PARAMS := LANES=32 LLR_WIDTH=5
ldpc-lanes64-l6_PARAMS := LANES=64 LLR_WIDTH=6
ldpc-lanes128-l7_PARAMS := LANES=128 LLR_WIDTH=7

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

.PHONY: all lint elab test unit accuracy mutants clean

all: lint elab test

lint: $(addprefix lint-,$(BUILDS)) $(addprefix lint-ldpc-,$(LDPC_SHIPPED))

elab: $(addprefix elab-,$(BUILDS)) $(addprefix elab-ldpc-,$(LDPC_SHIPPED))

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

lint-ldpc-%:
	@mkdir -p $(BUILD)/lint/atd_ldpc_top-$*
	verilator --lint-only -Wall --top-module atd_ldpc_top $(addprefix -G,$(call params,ldpc-$*)) \
	  -f $(LDPC_FILELIST) $(LDPC_WAIVERS) 2>&1 | tee $(BUILD)/lint/atd_ldpc_top-$*/verilator.log
	slang $(SLANG_FLAGS) --top atd_ldpc_top $(foreach p,$(call params,ldpc-$*),-G $(p)) \
	  -f $(LDPC_FILELIST) 2>&1 | tee $(BUILD)/lint/atd_ldpc_top-$*/slang.log

ldpc_elab_script = read_slang -D SYNTHESIS --top atd_ldpc_top $(foreach p,$(call params,ldpc-$(1)),-G $(p)) \
  -f $(LDPC_FILELIST); hierarchy -check -top atd_ldpc_top; proc; flatten; check -assert; \
  select -assert-none $(LATCHES)

elab-ldpc-%: lint-ldpc-%
	@mkdir -p $(BUILD)/elab/atd_ldpc_top-$*
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/atd_ldpc_top-$*/yosys.log -p '$(call ldpc_elab_script,$*)'
	slang $(SLANG_FLAGS) -D SYNTHESIS --top atd_ldpc_top $(foreach p,$(call params,ldpc-$*),-G $(p)) \
	  -f $(LDPC_FILELIST) 2>&1 | tee $(BUILD)/elab/atd_ldpc_top-$*/slang.log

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

# the ldpc decoder's bit-true model against floating-point layered decoding, reported in
# build/accuracy-ldpc/report.txt
.PHONY: accuracy-ldpc
accuracy-ldpc:
	python3 dv/accuracy/ldpc_accuracy.py --jobs 4 --report $(BUILD)/accuracy-ldpc/report.txt

# deliberate one-line rtl faults, each built from its own copy of rtl/ and run against its test
mutants:
	python3 dv/mutants/run.py --jobs $(JOBS)
	python3 dv/mutants/run.py --table dv/mutants/ldpc_mutants.tsv --jobs $(JOBS)

# the ldpc decoder's back-to-back jobs on its reference code, reported in
# build/ldpc-throughput/report.txt
.PHONY: throughput-ldpc
throughput-ldpc:
	ATD_LDPC_THROUGHPUT=1 $(PYTEST) dv/tests/ldpc/test_ldpc_throughput.py

# the ldpc decoder's top-level tests with longer random traffic and a cycle-by-cycle abort sweep
.PHONY: regress-ldpc
regress-ldpc:
	ATD_LDPC_EPOCHS=$(LDPC_EPOCHS) $(PYTEST) dv/tests/ldpc
LDPC_EPOCHS ?= 4

# back-to-back 16,384-bit jobs at eight engines, reported in build/throughput/report.txt
.PHONY: throughput
throughput:
	ATD_THROUGHPUT=1 $(PYTEST) dv/tests/top/test_top_throughput.py

# longer mixed random runs at eight engines, one seed after another, logs in build/regress
SEEDS ?= 1 2 3 4
EPOCHS ?= 60

.PHONY: regress
regress:
	@mkdir -p $(BUILD)/regress
	@failed=; for seed in $(SEEDS); do \
	  echo "seed $$seed, $(EPOCHS) epochs"; \
	  COCOTB_RANDOM_SEED=$$seed ATD_RANDOM_EPOCHS=$(EPOCHS) python3 -m pytest -p no:cacheprovider -ra dv/tests/top/test_top_random.py \
	    > $(BUILD)/regress/seed$$seed.log 2>&1 || failed="$$failed $$seed"; \
	done; \
	if [ -n "$$failed" ]; then echo "failed seeds:$$failed, see $(BUILD)/regress"; exit 1; fi

# line, branch and cover point coverage of the last test runs, the turbo decoder's in
# build/coverage/report.txt and the ldpc decoder's in build/coverage/ldpc/report.txt
.PHONY: coverage
coverage:
	python3 dv/coverage/report.py --build $(BUILD)/coverage

# formal proofs at small sizes, each sby file run from the repository root into build/formal
FORMAL_JOBS := $(sort $(wildcard formal/*.sby))
FORMAL_TOOLS := sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla

# tasks at once, one a core and at most four, because more solvers than cores cost CPU time
FORMAL_PAR := $(shell jobs=$(JOBS); echo $$(( jobs < 4 ? jobs : 4 )))

.PHONY: formal
formal:
	$(if $(FORMAL_JOBS),,$(error no formal/*.sby found))
	@for tool in $(FORMAL_TOOLS); do command -v $$tool > /dev/null || { echo "$$tool not found"; exit 1; }; done
	@mkdir -p $(BUILD)/formal
	for job in $(FORMAL_JOBS); do \
	  TMPDIR=/tmp sby -f -j $(FORMAL_PAR) --prefix $(BUILD)/formal/$$(basename $$job .sby) $$job || exit 1; \
	done

# synthesis and slow-corner timing on asap7 through the stock OpenROAD flow, of both blocks at
# their full sizes, each in its own folder: the turbo decoder (ATD_CONFIG=full) and the ldpc
# decoder (ATD_CONFIG=ldpc). ATD_CONFIG on the command line picks one configuration, and
# SYNTH_DESIGN one module of it, of the turbo decoder unless ATD_CONFIG names the other.
SYNTH_DESIGN ?=
ifeq ($(origin ATD_CONFIG),command line)
SYNTH_CONFIGS := $(ATD_CONFIG)
else ifneq ($(SYNTH_DESIGN),)
SYNTH_CONFIGS := full
else
SYNTH_CONFIGS := full ldpc
endif
synth_home = $(BUILD)/synth$(if $(filter ldpc%,$(1)),-ldpc)
ORFS = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk ATD_CONFIG=$(1) \
  WORK_HOME=$(CURDIR)/$(call synth_home,$(1)) $(if $(SYNTH_DESIGN),DESIGN_NAME=$(SYNTH_DESIGN))

.PHONY: synth synth-ldpc
synth: $(addprefix synth-config-,$(SYNTH_CONFIGS))

synth-ldpc: synth-config-ldpc

synth-config-%:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point at OpenROAD-flow-scripts/flow))
	TMPDIR=/tmp $(call ORFS,$*) synth
	$(call ORFS,$*) run RUN_SCRIPT=$(CURDIR)/syn/synth_timing.tcl RUN_LOG_NAME_STEM=1_3_synth_timing \
	  OPENROAD_EXE=$$(command -v sta)

# layout unit by unit through the whole flow, each checked by its reports, the whole engine
# around its hardened recursion units, then the gate-level tests of the reduced top's netlist,
# started from x in Icarus. The whole reduced top and the flat engine (PNR_CONFIGS=layout,
# engine) need more memory than 20 GB.
PNR_CONFIGS ?=
PNR_UNITS ?= atd_ilv atd_iter_ctrl atd_out_stage atd_regs atd_in_stage atd_xmem
PNR_ENGINE_UNITS ?= atd_acs
PNR_CORES ?= 4
PNR_HOME := $(BUILD)/pnr
PNR = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(CURDIR)/$(PNR_HOME) NUM_CORES=$(PNR_CORES)

.PHONY: pnr gate
pnr: $(addprefix pnr-,$(PNR_CONFIGS)) $(addprefix pnr-unit-,$(PNR_UNITS)) \
  $(addprefix pnr-engine-,$(PNR_ENGINE_UNITS)) pnr-hier gate pnr-ldpc

# a unit alone at the sizes of the layout build, or a part of the engine at its defaults
pnr-unit-%:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point at OpenROAD-flow-scripts/flow))
	TMPDIR=/tmp $(PNR) ATD_CONFIG=layout DESIGN_NAME=$*
	$(PNR) ATD_CONFIG=layout DESIGN_NAME=$* run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl \
	  RUN_LOG_NAME_STEM=pnr_report

pnr-engine-%:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point at OpenROAD-flow-scripts/flow))
	TMPDIR=/tmp $(PNR) ATD_CONFIG=engine DESIGN_NAME=$*
	$(PNR) ATD_CONFIG=engine DESIGN_NAME=$* run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl \
	  RUN_LOG_NAME_STEM=pnr_report

pnr-%:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point at OpenROAD-flow-scripts/flow))
	TMPDIR=/tmp $(PNR) ATD_CONFIG=$*
	$(PNR) ATD_CONFIG=$* run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report

# the engine at its defaults around its recursion units, each unit hardened first as a block
# and checked alone. The flow reads a block's _typ.lib in synthesis, and generate_abstract
# writes only one view per corner, so the slow view is copied to it. The abstract is only
# written again after a new layout of the block, and the copy keeps its date, so that
# a second run does not synthesize the engine again.
PNR_BLOCKS := atd_acs_fwd atd_acs_bwd
PNR_BLOCK = $(PNR) ATD_CONFIG=hier DESIGN_NAME=$(1) DESIGN_NICKNAME=atd_siso_$(1)
pnr_block_results = $(PNR_HOME)/results/asap7/atd_siso_$(1)/hier

.PHONY: pnr-hier
pnr-hier: $(addprefix pnr-block-,$(PNR_BLOCKS))
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point at OpenROAD-flow-scripts/flow))
	TMPDIR=/tmp $(PNR) ATD_CONFIG=hier
	$(PNR) ATD_CONFIG=hier run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report

pnr-block-%:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point at OpenROAD-flow-scripts/flow))
	TMPDIR=/tmp $(call PNR_BLOCK,$*) finish
	if [ ! $(call pnr_block_results,$*)/$*.lef -nt $(call pnr_block_results,$*)/6_final.odb ]; then \
	  $(call PNR_BLOCK,$*) generate_abstract; \
	fi
	cp -p $(call pnr_block_results,$*)/$*_WC.lib $(call pnr_block_results,$*)/$*_typ.lib
	$(call PNR_BLOCK,$*) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report

gate:
	TMPDIR=/tmp $(PNR) ATD_CONFIG=layout synth
	python3 syn/gate_test.py --netlist $(PNR_HOME)/results/asap7/atd_top/layout/1_2_yosys.v \
	  --config layout

# the ldpc decoder's layout build (ATD_CONFIG=ldpc-layout), laid out unit by unit because its
# top has about twice the cells that a layout here can take. The layer processor is at that
# limit alone, so its read, finalize and write parts are laid out in its place. gate-ldpc
# then simulates the whole top's netlist from x in Icarus.
PNR_LDPC_UNITS ?= atd_ldpc_ctrl atd_ldpc_prof atd_ldpc_app atd_ldpc_out atd_ldpc_in \
  atd_ldpc_lpu_final atd_ldpc_lpu_read atd_ldpc_lpu_write atd_ldpc_regs

.PHONY: pnr-ldpc gate-ldpc
pnr-ldpc: $(addprefix pnr-ldpc-unit-,$(PNR_LDPC_UNITS)) gate-ldpc

pnr-ldpc-unit-%:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point at OpenROAD-flow-scripts/flow))
	TMPDIR=/tmp $(PNR) ATD_CONFIG=ldpc-layout DESIGN_NAME=$*
	$(PNR) ATD_CONFIG=ldpc-layout DESIGN_NAME=$* run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl \
	  RUN_LOG_NAME_STEM=pnr_report

gate-ldpc:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point at OpenROAD-flow-scripts/flow))
	TMPDIR=/tmp $(PNR) ATD_CONFIG=ldpc-layout synth
	python3 syn/gate_ldpc_test.py --config ldpc-layout \
	  --netlist $(PNR_HOME)/results/asap7/atd_ldpc_top/ldpc-layout/1_2_yosys.v --build $(BUILD)/gate

clean:
	rm -rf $(BUILD)
