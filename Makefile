# Niihau-FEC build: lint, elaboration and tests

ZMAX ?= 64
TESTS ?=
SEED ?= 1
ONUS ?= 32
NOISY ?= 4

PYTHON ?= python3
VENV ?= build/venv
VENV_STAMP := $(VENV)/.installed
PIP_PACKAGES := cocotb==2.1.0 cocotb-coverage==2.0 galois numpy pytest

LINT_ZMAX := 64 256
ELAB_ZMAX ?= 64
JOBS ?= $(shell nproc)
BUILD := build
TOP := nh_top
RTL_F := rtl/nh_top.f
SVA_F := rtl/nh_sva.f
WAIVERS := rtl/lint/nh_waivers.vlt

# Yosys's abc hangs with a long TMPDIR
export TMPDIR := /tmp

VERILATOR_LINT := verilator --lint-only -Wall $(WAIVERS)
SLANG_LINT := slang -Wextra -Werror --top $(TOP)

.PHONY: all lint elab test venv clean

all: lint test elab

# lint
# Both linters read the whole top with its bound checkers at every shipped ZMAX.
LINT_TARGETS := $(foreach z,$(LINT_ZMAX),lint-verilator-$(z) lint-slang-$(z))

lint: $(LINT_TARGETS)

lint-verilator-%:
	$(VERILATOR_LINT) --top-module $(TOP) -GZMAX=$* -F $(RTL_F) -F $(SVA_F)

lint-slang-%:
	$(SLANG_LINT) -G ZMAX=$* -F $(RTL_F) -F $(SVA_F)

# elaboration
# read_slang flattens the design, so check also sees loops that cross module
# boundaries. Latches are searched for after proc, and check fails on
# undriven or multiply driven nets and on combinational loops.
ELAB_LOG = $(BUILD)/elab/elab_z$(ELAB_ZMAX).log
ELAB_SCRIPT = read_slang -G ZMAX=$(ELAB_ZMAX) --top $(TOP) -F $(RTL_F);
ELAB_SCRIPT += hierarchy -check -top $(TOP);
ELAB_SCRIPT += proc;
ELAB_SCRIPT += select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr;
ELAB_SCRIPT += opt_clean;
ELAB_SCRIPT += check -assert

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(ELAB_LOG) -p '$(ELAB_SCRIPT)'

# tests
test: $(VENV_STAMP)
	$(VENV)/bin/python dv/run.py --tests "$(TESTS)" --zmax $(ZMAX) --seed $(SEED) \
	  --onus $(ONUS) --noisy $(NOISY) --jobs $(JOBS)

# unit testbenches and target measurements
test-co: $(VENV_STAMP)
	$(VENV)/bin/python dv/run.py --tests co_unit --seed $(SEED) --jobs $(JOBS)

test-dc: $(VENV_STAMP)
	$(VENV)/bin/python dv/run.py --tests dc_unit --seed $(SEED) --jobs $(JOBS)

accuracy: $(VENV_STAMP)
	$(VENV)/bin/python dv/model/accuracy.py --z 256 --words 20000

delineation: $(VENV_STAMP)
	$(VENV)/bin/python dv/run.py --tests co_unit_full --seed $(SEED) --jobs $(JOBS)

# mutants, every row of the table unless MUTANT_UNITS names some units
MUTANT_UNITS ?=

mutants: $(VENV_STAMP)
	$(VENV)/bin/python dv/mutants/run.py --units "$(MUTANT_UNITS)" --jobs $(JOBS)

# synthesis
# make synth maps every distinct module of the full-size design once: the
# units and the decoder's sub-units on their own, then the decoder and the top
# with those as black boxes, timed in OpenSTA through models written from the
# unit netlists. synth-units maps the units and sub-units at ZMAX=64. Two flow
# jobs run at a time to bound memory, the largest first.
SYN_ZMAX := 256
SYN_UNIT_ZMAX := 64
SYN_JOBS ?= 2
SYN_DC_PARTS := nh_dc_col nh_dc_cng nh_dc_msg nh_dc_load nh_dc_unload nh_dc_ctl
SYN_UNITS := nh_ig nh_co nh_gs nh_ro nh_rg nh_ct nh_sc
SYN_WORK := $(abspath $(BUILD)/syn)
SYN_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(SYN_WORK) DESIGN_NAME=$(1) ZMAX=$(2)
SYN_STA = $(call SYN_FLOW,$(1),$(2)) run RUN_SCRIPT=$(abspath syn/nh_sta.tcl) \
  OPENROAD_EXE=$$(command -v sta) RUN_LOG_NAME_STEM=1_3_sta NH_STA_STEP="$(3)"
SYN_RESULTS = $(SYN_WORK)/results/asap7/$(1)_z$(2)/base
SYN_REPORTS = $(foreach design,$(1),$(SYN_WORK)/reports/asap7/$(design)_z$(2)/base)
SYN_MODEL = $(SYN_WORK)/models/$(1)_z$(2)_WC.lib

# one target per design and ZMAX, such as syn-unit-nh_dc_col-256. A unit's
# report and model are redone only where they are older than its netlist, and
# the decoder and top are always timed again over the current models.
syn_design = $(word 1,$(subst -, ,$*))
syn_zmax = $(word 2,$(subst -, ,$*))
syn_netlist = $(call SYN_RESULTS,$(1),$(2))/1_2_yosys.v
syn_stale = test $(1) -nt $(call syn_netlist,$(2),$(3)) ||

.PHONY: test-co test-dc accuracy delineation mutants synth synth-units syn-flow-home

syn-flow-home:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "error: FLOW_HOME does not point at the OpenROAD flow" >&2; exit 1; }

syn-unit-%: syn-flow-home
	$(call SYN_FLOW,$(syn_design),$(syn_zmax)) synth
	$(call syn_stale,$(call SYN_REPORTS,$(syn_design),$(syn_zmax))/1_Post_synthesis.rpt,$(syn_design),$(syn_zmax)) \
	  $(call SYN_FLOW,$(syn_design),$(syn_zmax)) synth-report

syn-model-%: syn-unit-%
	$(call syn_stale,$(call SYN_MODEL,$(syn_design),$(syn_zmax)),$(syn_design),$(syn_zmax)) \
	  $(call SYN_STA,$(syn_design),$(syn_zmax),model)

syn-nh_dc-%: $(foreach part,$(SYN_DC_PARTS),syn-model-$(part)-%)
	$(call SYN_FLOW,nh_dc,$*) $(call syn_netlist,nh_dc,$*)
	$(call SYN_STA,nh_dc,$*,report model)

syn-nh_top-%: $(foreach unit,$(SYN_UNITS),syn-model-$(unit)-%) syn-nh_dc-%
	$(call SYN_FLOW,nh_top,$*) $(call syn_netlist,nh_top,$*)
	$(call SYN_STA,nh_top,$*,report)

# Every design is attempted before the report, which fails on any missing one
synth:
	$(MAKE) -k -j$(SYN_JOBS) syn-nh_top-$(SYN_ZMAX); status=$$?; \
	$(PYTHON) syn/nh_report.py --top nh_top \
	  $(call SYN_REPORTS,nh_top nh_dc $(SYN_DC_PARTS) $(SYN_UNITS),$(SYN_ZMAX)) && exit $$status

synth-units:
	$(MAKE) -k -j$(SYN_JOBS) $(foreach unit,$(SYN_DC_PARTS) $(SYN_UNITS),syn-unit-$(unit)-$(SYN_UNIT_ZMAX)); \
	status=$$?; \
	$(PYTHON) syn/nh_report.py $(call SYN_REPORTS,$(SYN_DC_PARTS) $(SYN_UNITS),$(SYN_UNIT_ZMAX)) && \
	  exit $$status

# Python environment
venv: $(VENV_STAMP)

$(VENV_STAMP):
	$(PYTHON) -m venv $(VENV)
	$(VENV)/bin/pip install --quiet --no-cache-dir $(PIP_PACKAGES)
	touch $@

clean:
	rm -rf $(BUILD)/elab $(BUILD)/sim_zmax* $(BUILD)/sim_co $(BUILD)/sim_dc_zmax* $(BUILD)/syn $(BUILD)/mutants \
	  $(BUILD)/blocks $(BUILD)/ci
