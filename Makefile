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
# make synth takes the full-size design through the OpenROAD flow in
# FLOW_HOME. SYN_DESIGN and SYN_ZMAX select a unit or decoder sub-unit, and
# synth-units runs them all at ZMAX=64, one after the other to bound memory.
SYN_DESIGN ?= nh_top
SYN_ZMAX ?= 256
SYN_UNITS := nh_gs nh_co nh_ig nh_ct nh_sc nh_ro nh_rg nh_dc_col nh_dc_cng nh_dc_msg
SYN_WORK := $(abspath $(BUILD)/syn)
SYN_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(SYN_WORK)
SYN_REPORTS = $(SYN_WORK)/reports/asap7/$(1)_z$(2)/base

.PHONY: test-co test-dc accuracy delineation mutants synth synth-units syn-flow-home

syn-flow-home:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "error: FLOW_HOME does not point at the OpenROAD flow" >&2; exit 1; }

synth: syn-flow-home
	$(SYN_FLOW) DESIGN_NAME=$(SYN_DESIGN) ZMAX=$(SYN_ZMAX) synth synth-report
	$(PYTHON) syn/nh_report.py $(call SYN_REPORTS,$(SYN_DESIGN),$(SYN_ZMAX))

synth-units: syn-flow-home
	set -e; for unit in $(SYN_UNITS); do \
	  $(SYN_FLOW) DESIGN_NAME=$$unit ZMAX=64 synth synth-report; \
	done
	$(PYTHON) syn/nh_report.py $(foreach unit,$(SYN_UNITS),$(call SYN_REPORTS,$(unit),64))

# Python environment
venv: $(VENV_STAMP)

$(VENV_STAMP):
	$(PYTHON) -m venv $(VENV)
	$(VENV)/bin/pip install --quiet --no-cache-dir $(PIP_PACKAGES)
	touch $@

clean:
	rm -rf $(BUILD)/elab $(BUILD)/sim_zmax* $(BUILD)/sim_co $(BUILD)/sim_dc_zmax* $(BUILD)/syn $(BUILD)/mutants
