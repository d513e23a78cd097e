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
# The models carry line and cover-point coverage unless COVER=0, and a run of
# the CI list leaves the data that make coverage checks. The name is not
# COVERAGE, because make exports a variable set on its command line and cocotb
# then starts Python coverage.
COVER ?= 1
COVERAGE_FLAG = $(if $(filter 1,$(COVER)),--coverage,--no-coverage)

test: $(VENV_STAMP)
	$(VENV)/bin/python dv/run.py --tests "$(TESTS)" --zmax $(ZMAX) --seed $(SEED) \
	  --onus $(ONUS) --noisy $(NOISY) --jobs $(JOBS) $(COVERAGE_FLAG)

# unit testbenches and target measurements
test-co: $(VENV_STAMP)
	$(VENV)/bin/python dv/run.py --tests co_unit --seed $(SEED) --jobs $(JOBS)

test-dc: $(VENV_STAMP)
	$(VENV)/bin/python dv/run.py --tests dc_unit --seed $(SEED) --jobs $(JOBS)

test-sc: $(VENV_STAMP)
	$(VENV)/bin/python dv/run.py --tests sc_unit --seed $(SEED) --jobs $(JOBS)

test-rg: $(VENV_STAMP)
	$(VENV)/bin/python dv/run.py --tests rg_unit --seed $(SEED) --jobs $(JOBS)

accuracy: $(VENV_STAMP)
	$(VENV)/bin/python dv/model/accuracy.py --z 256 --words 20000

delineation: $(VENV_STAMP)
	$(VENV)/bin/python dv/run.py --tests co_unit_full --seed $(SEED) --jobs $(JOBS)

# Targets 1 and 2 at full size. The figures are the lines of each test's log
# that start with its target.
TARGET_ZMAX ?= 256
TARGET1_BURSTS ?= 200
TARGET2_BURSTS ?= 128
TARGET_LOG = $(BUILD)/sim_zmax$(TARGET_ZMAX)/run_seed$(SEED)/$(1)/sim.log

.PHONY: target1 target2 operating-point

# Eb/N0 of target 1 at TARGET_ZMAX, from the fixed-point model alone
operating-point: $(VENV_STAMP)
	$(VENV)/bin/python dv/model/operating_point.py --z $(TARGET_ZMAX) --jobs $(JOBS)

target1: $(VENV_STAMP)
	$(VENV)/bin/python dv/run.py --tests test_target1_line_rate --zmax $(TARGET_ZMAX) --seed $(SEED) \
	  --bursts $(TARGET1_BURSTS) --jobs $(JOBS) --no-coverage; status=$$?; \
	grep -o "target 1.*" $(call TARGET_LOG,test_target1_line_rate); exit $$status

target2: $(VENV_STAMP)
	$(VENV)/bin/python dv/run.py --tests test_target2_isolation --zmax $(TARGET_ZMAX) --seed $(SEED) \
	  --onus $(ONUS) --noisy $(NOISY) --bursts $(TARGET2_BURSTS) --jobs $(JOBS) --no-coverage; status=$$?; \
	grep -o "target 2.*" $(call TARGET_LOG,test_target2_isolation); exit $$status

# The forced-stop tests at full size, with Z = 256 codewords of 12-row
# codes; CI runs them at ZMAX=64. The figures are the lines of each test's
# log that start with "forced stops".
FORCED_STOP_TESTS := test_high_water_no_overflow test_overflow_above_capacity test_sched_stop_per_lift

.PHONY: forced-stops-256

forced-stops-256: $(VENV_STAMP)
	$(VENV)/bin/python dv/run.py --tests "$(FORCED_STOP_TESTS)" --zmax 256 --seed $(SEED) --jobs $(JOBS) --no-coverage; \
	status=$$?; for test in $(FORCED_STOP_TESTS); do \
	  grep -o "forced stops.*" $(BUILD)/sim_zmax256/run_seed$(SEED)/$$test/sim.log || status=1; done; \
	exit $$status

# The line-rate delivery test at each DELIVERY_ZMAX with Z = ZMAX codewords,
# a train long enough that a loss of a few cycles per codeword would fill
# reorder and overflow ingest. CI runs it at ZMAX=64 with 120 codewords. The
# figures are the lines of each run's log that start with "delivery".
DELIVERY_ZMAX ?= 128 256
DELIVERY_CODEWORDS ?= 600

.PHONY: delivery-rate

delivery-rate: $(VENV_STAMP)
	status=0; for zmax in $(DELIVERY_ZMAX); do \
	  $(VENV)/bin/python dv/run.py --tests test_line_rate_delivery --zmax $$zmax --seed $(SEED) \
	    --codewords $(DELIVERY_CODEWORDS) --jobs $(JOBS) --no-coverage || status=1; \
	  grep -o "delivery at Z.*" $(BUILD)/sim_zmax$$zmax/run_seed$(SEED)/test_line_rate_delivery/sim.log || status=1; \
	done; exit $$status

# coverage of the last make test, which must have run the whole CI list,
# merged and checked against dv/coverage_check/exclusions.csv; the figures
# are in build/coverage
coverage: $(VENV_STAMP)
	$(VENV)/bin/python dv/coverage_check/report.py

.PHONY: coverage

# mutants, every row of the table unless MUTANT_UNITS names some units
MUTANT_UNITS ?=

mutants: $(VENV_STAMP)
	$(VENV)/bin/python dv/mutants/run.py --units "$(MUTANT_UNITS)" --jobs $(JOBS)

# equivalence proofs of the mutant rows whose waiver says they are proved,
# two at a time, with one control row that must fail
EQUIV_JOBS ?= 2

equiv:
	$(PYTHON) dv/mutants/equiv/equiv.py --jobs $(EQUIV_JOBS)

.PHONY: equiv

# nh_dc's wiring against the revision before its check-node links were
# rewritten as slices, with the sub-units as black boxes
DC_LINKS_GOLD ?= 77021d5730367c0e81a68674609e9d8ee25f251e
equiv-dc-links:
	$(PYTHON) dv/units/dc/rev_equiv.py wiring --rev $(DC_LINKS_GOLD) --timeout 1200

.PHONY: equiv-dc-links

# the ingest write path over its geometry classes on a cycle model, then each
# deliberate fault of the model, which the sweep must catch
INGEST_SWEEP_FAULTS := gap-on-words empty-run-clears parity-same-cycle
SWEEP_JOBS ?= 2

ingest-sweep:
	$(PYTHON) dv/units/ig/sweep.py --jobs $(SWEEP_JOBS)
	$(foreach fault,$(INGEST_SWEEP_FAULTS),$(PYTHON) dv/units/ig/sweep.py --jobs $(SWEEP_JOBS) --fault $(fault) &&) true

.PHONY: ingest-sweep

# formal proofs at small sizes, and the deliberate faults that each must catch
FORMAL_JOBS ?= 2

formal:
	$(PYTHON) formal/run.py --jobs $(FORMAL_JOBS)

formal-faults:
	$(PYTHON) formal/run.py --faults --jobs $(FORMAL_JOBS)

.PHONY: formal formal-faults

# deliberate faults in the decoder and the scheduler, each of which a bound
# checker must catch in the unit testbench
checker-faults: $(VENV_STAMP)
	$(VENV)/bin/python dv/checker_faults/run.py --jobs $(JOBS)

.PHONY: checker-faults

# proof of the column slice against its version at revision COL_REV
COL_REV ?=
COL_EQUIV_ZMAX ?= 16

equiv-col:
	@test -n "$(COL_REV)" || { echo "error: set COL_REV to the reference revision" >&2; exit 1; }
	$(PYTHON) dv/units/dc/rev_equiv.py column --rev $(COL_REV) --zmax $(COL_EQUIV_ZMAX)

.PHONY: equiv-col

# synthesis
# make synth maps every distinct module of the full-size design once: the
# units, the decoder's sub-units and the ingest parts on their own,
# then the decoder, ingest and the top with those as black boxes, timed in
# OpenSTA through models written from the unit netlists. The top's reports
# add the worst path between each pair of units. synth-units maps the units
# and sub-units at ZMAX=64. Two flow jobs run at a time to bound memory, the
# largest first.
SYN_ZMAX := 256
SYN_UNIT_ZMAX := 64
SYN_JOBS ?= 2
SYN_DC_PARTS := nh_dc_col nh_dc_cng nh_dc_msg nh_dc_load nh_dc_unload nh_dc_ctl
SYN_IG_PARTS := nh_ig_place nh_ig_write nh_ig_open nh_ig_rd
SYN_UNITS := nh_co nh_gs nh_ro nh_rg nh_ct nh_sc
SYN_WORK := $(abspath $(BUILD)/syn)
SYN_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(SYN_WORK) DESIGN_NAME=$(1) ZMAX=$(2) $(SYN_FLOW_ARGS)
SYN_STA_LIMIT ?= 2h
SYN_CORNERS := WC BC
# Steps are joined by +, because the flow splits a variable with a space.
SYN_STA = { $(foreach corner,$(SYN_CORNERS),$(call SYN_FLOW,$(1),$(2)) run \
  RUN_SCRIPT=$(abspath syn/nh_sta.tcl) OPENROAD_EXE="timeout $(SYN_STA_LIMIT) $$(command -v sta)" \
  RUN_LOG_NAME_STEM=1_3_sta_$(subst +,_,$(3))_$(corner) NH_STA_STEP=$(3) \
  NH_STA_CORNER=$(corner) &&) true; }
SYN_RESULTS = $(SYN_WORK)/results/asap7/$(1)_z$(2)/base
SYN_REPORTS = $(foreach design,$(1),$(SYN_WORK)/reports/asap7/$(design)_z$(2)/base)
SYN_MODEL = $(SYN_WORK)/models/$(1)_z$(2)_WC.lib

# one target per design and ZMAX, such as syn-unit-nh_dc_col-256. A report
# and model are redone only where they are older than the netlist or, for the
# decoder, ingest and top, than a model they read (the last corner's are
# checked, because the corners run in order). Every
# report comes from OpenSTA through syn/nh_sta.tcl, one run per corner of
# syn/config.mk. A timing run that passes SYN_STA_LIMIT is killed and leaves no
# report, so a stall fails its target.
syn_design = $(word 1,$(subst -, ,$*))
syn_zmax = $(word 2,$(subst -, ,$*))
syn_netlist = $(call SYN_RESULTS,$(1),$(2))/1_2_yosys.v
syn_stale = test $(1) -nt $(call syn_netlist,$(2),$(3)) ||
syn_models = $(foreach box,$(1),$(call SYN_MODEL,$(box),$(2)) $(subst _WC.lib,_BC.lib,$(call SYN_MODEL,$(box),$(2))))
syn_stale_over = $(foreach file,$(call syn_netlist,$(2),$(3)) $(call syn_models,$(4),$(3)),test $(1) -nt $(file) &&) true ||

.PHONY: test-co test-dc test-sc test-rg accuracy delineation mutants synth synth-units syn-flow-home syn-reset

syn-flow-home:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "error: FLOW_HOME does not point at the OpenROAD flow" >&2; exit 1; }

syn-unit-%: syn-flow-home
	$(call SYN_FLOW,$(syn_design),$(syn_zmax)) synth
	$(call syn_stale,$(call SYN_REPORTS,$(syn_design),$(syn_zmax))/1_Post_synthesis_BC.rpt,$(syn_design),$(syn_zmax)) \
	  $(call SYN_STA,$(syn_design),$(syn_zmax),report)
	test -f $(call SYN_REPORTS,$(syn_design),$(syn_zmax))/1_Post_synthesis.rpt -a \
	  -f $(call SYN_REPORTS,$(syn_design),$(syn_zmax))/1_Post_synthesis_BC.rpt

# A stale model is written in the same run as the report, which saves a
# timing update per corner.
syn-model-%: syn-flow-home
	$(call SYN_FLOW,$(syn_design),$(syn_zmax)) synth
	$(call syn_stale,$(subst _WC.lib,_BC.lib,$(call SYN_MODEL,$(syn_design),$(syn_zmax))),$(syn_design),$(syn_zmax)) \
	  $(call SYN_STA,$(syn_design),$(syn_zmax),report+model)
	$(call syn_stale,$(call SYN_REPORTS,$(syn_design),$(syn_zmax))/1_Post_synthesis_BC.rpt,$(syn_design),$(syn_zmax)) \
	  $(call SYN_STA,$(syn_design),$(syn_zmax),report)
	test -f $(call SYN_REPORTS,$(syn_design),$(syn_zmax))/1_Post_synthesis.rpt -a \
	  -f $(call SYN_REPORTS,$(syn_design),$(syn_zmax))/1_Post_synthesis_BC.rpt -a \
	  -f $(call SYN_MODEL,$(syn_design),$(syn_zmax)) -a \
	  -f $(subst _WC.lib,_BC.lib,$(call SYN_MODEL,$(syn_design),$(syn_zmax)))

syn-nh_dc-%: $(foreach part,$(SYN_DC_PARTS),syn-model-$(part)-%)
	$(call SYN_FLOW,nh_dc,$*) $(call syn_netlist,nh_dc,$*)
	$(call syn_stale_over,$(subst _WC.lib,_BC.lib,$(call SYN_MODEL,nh_dc,$*)),nh_dc,$*,$(SYN_DC_PARTS)) \
	  $(call SYN_STA,nh_dc,$*,report+model)
	test -f $(call SYN_REPORTS,nh_dc,$*)/1_Post_synthesis.rpt -a -f $(call SYN_MODEL,nh_dc,$*) -a \
	  -f $(call SYN_REPORTS,nh_dc,$*)/1_Post_synthesis_BC.rpt -a \
	  -f $(subst _WC.lib,_BC.lib,$(call SYN_MODEL,nh_dc,$*))

syn-nh_ig-%: $(foreach part,$(SYN_IG_PARTS),syn-model-$(part)-%)
	$(call SYN_FLOW,nh_ig,$*) $(call syn_netlist,nh_ig,$*)
	$(call syn_stale_over,$(subst _WC.lib,_BC.lib,$(call SYN_MODEL,nh_ig,$*)),nh_ig,$*,$(SYN_IG_PARTS)) \
	  $(call SYN_STA,nh_ig,$*,report+model)
	test -f $(call SYN_REPORTS,nh_ig,$*)/1_Post_synthesis.rpt -a -f $(call SYN_MODEL,nh_ig,$*) -a \
	  -f $(call SYN_REPORTS,nh_ig,$*)/1_Post_synthesis_BC.rpt -a \
	  -f $(subst _WC.lib,_BC.lib,$(call SYN_MODEL,nh_ig,$*))

syn-nh_top-%: $(foreach unit,$(SYN_UNITS),syn-model-$(unit)-%) syn-nh_ig-% syn-nh_dc-%
	$(call SYN_FLOW,nh_top,$*) $(call syn_netlist,nh_top,$*)
	$(call syn_stale_over,$(call SYN_REPORTS,nh_top,$*)/1_Post_synthesis_BC.rpt,nh_top,$*,$(SYN_UNITS) nh_ig nh_dc) \
	  $(call SYN_STA,nh_top,$*,report+boxes)
	test -f $(call SYN_REPORTS,nh_top,$*)/1_Post_synthesis.rpt -a \
	  -f $(call SYN_REPORTS,nh_top,$*)/1_Post_synthesis_BC.rpt

# Every design is attempted before the report, which fails on any missing one
synth:
	$(MAKE) -k -j$(SYN_JOBS) syn-nh_top-$(SYN_ZMAX); status=$$?; \
	$(PYTHON) syn/nh_report.py --top nh_top $(call SYN_REPORTS,nh_top nh_dc $(SYN_DC_PARTS) \
	  nh_ig $(SYN_IG_PARTS) $(SYN_UNITS),$(SYN_ZMAX)) && exit $$status

synth-units:
	$(MAKE) -k -j$(SYN_JOBS) $(foreach unit,$(SYN_DC_PARTS) $(SYN_UNITS),syn-unit-$(unit)-$(SYN_UNIT_ZMAX)) \
	  syn-nh_ig-$(SYN_UNIT_ZMAX); status=$$?; \
	$(PYTHON) syn/nh_report.py $(call SYN_REPORTS,$(SYN_DC_PARTS) $(SYN_UNITS) \
	  nh_ig $(SYN_IG_PARTS),$(SYN_UNIT_ZMAX)) && exit $$status

# reset release
# syn-reset times the reset release of nh_top at both corners: the path from
# the synchronizer into every release register, recovery and removal of the
# flops that nh_top's own register clears, and each unit register's arrival
# at the unit's rst_n against the port budget of the unit's own run. Those
# paths lie inside nh_top, so it is synthesized at ZMAX=64 with its units as
# black boxes that timing links as empty cells, without their models.
RESET_WORK := $(abspath $(BUILD)/syn-reset)
RESET_UNITS := $(patsubst nh_%,%,$(SYN_UNITS) nh_ig nh_dc)

syn-reset: SYN_FLOW_ARGS = WORK_HOME=$(RESET_WORK) NH_BOX_MODELS=0
syn-reset: syn-flow-home
	$(call SYN_FLOW,nh_top,$(SYN_UNIT_ZMAX)) $(RESET_WORK)/results/asap7/nh_top_z$(SYN_UNIT_ZMAX)/base/1_2_yosys.v
	$(call SYN_STA,nh_top,$(SYN_UNIT_ZMAX),report)
	$(PYTHON) syn/nh_report.py --release $(RESET_UNITS) -- \
	  $(RESET_WORK)/reports/asap7/nh_top_z$(SYN_UNIT_ZMAX)/base

# layout
# make pnr takes every distinct module through the whole flow at ZMAX=64, one
# at a time and hardest first, then prints one line per module from the
# flow's reports. The check-node group is past what one run routes here, so
# its check node goes through on its own. The sequencer, reorder and per-ONU
# counter units are past 40,000 cells at ZMAX=64, so their sub-modules go
# through instead. The correlator (about 74,000 cells) holds nothing but nine
# copies of one 16-lane group, so that group goes through in its place.
# PNR_MODULES overrides the list.
PNR_ZMAX := 64
PNR_MODULES ?= nh_dc_col nh_dc_cnode nh_dc_msg nh_dc_unload nh_dc_load nh_dc_ctl nh_ig_write nh_ig_open \
  nh_ig_rd nh_ig_place nh_gs_table nh_gs_head nh_gs_abort nh_gs_accept nh_gs_line nh_ro_abort nh_ro_pages \
  nh_ro_out nh_ro_age nh_ro_feed nh_rg_onu nh_ct nh_sc nh_co_group
PNR_WORK := $(abspath $(BUILD)/pnr)
PNR_CORES ?= $(JOBS)
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(PNR_WORK) DESIGN_NAME=$(1) ZMAX=$(PNR_ZMAX) NH_LAYOUT=1 NUM_CORES=$(PNR_CORES)

.PHONY: pnr

pnr-%: syn-flow-home
	$(call PNR_FLOW,$*) finish

# The corner report of a layout that finished without it
pnr-corners-%: syn-flow-home
	$(call PNR_FLOW,$*) run RUN_SCRIPT=$(abspath syn/nh_corners.tcl) RUN_LOG_NAME_STEM=6_corners

pnr:
	$(MAKE) -k $(addprefix pnr-,$(PNR_MODULES)); status=$$?; \
	$(PYTHON) syn/nh_pnr_report.py --work $(PNR_WORK) --zmax $(PNR_ZMAX) $(PNR_MODULES) && exit $$status

# gate-level test
# make gl-test builds nh_top from the netlists of its distinct modules at
# ZMAX=64, wired by the RTL above them, and runs the reset check in Icarus
# started from X with every netlist in, then test_burst_mix in Verilator
# with one group of netlists at a time. A Verilator model takes about 20 kB
# a cell, so all of them in one model (about 770,000 cells) would need some
# 15 GB. The column slices and check-node groups stay at RTL in both, because
# 64 slices and 8 groups in gates are past what a simulation here holds. The
# netlists are those of make synth-units. Verilator takes the harness's own
# flop models, because it cannot read the PDK's flop tables. Ingest is split
# in two groups of about 93,000 cells each, because Verilator's build of all
# its 186,000 cells had passed 3.4 GB and was still growing.
GL_ZMAX := 64
GL_GROUPS := decoder line output ingest ingest-write
GL_GROUP_decoder := nh_dc_msg nh_dc_load nh_dc_unload nh_dc_ctl
GL_GROUP_line := nh_co nh_gs
GL_GROUP_output := nh_ro nh_rg nh_ct nh_sc
GL_GROUP_ingest := nh_ig nh_ig_place
GL_GROUP_ingest-write := nh_ig_write nh_ig_open nh_ig_rd
GL_NETLISTS := $(foreach group,$(GL_GROUPS),$(GL_GROUP_$(group)))
GL_TESTS ?= test_burst_mix
GL_WORK := $(abspath $(BUILD)/gl)
GL_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS = $(foreach group,AO OA INVBUF SIMPLE,$(wildcard $(GL_CELL_DIR)/asap7sc7p5t_$(group)_RVT_TT_*.v))
GL_FLOPS = $(wildcard $(GL_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_*.v)
GL_SOURCES = $(PYTHON) dv/gl.py --zmax $(GL_ZMAX) \
  $(foreach design,$(GL_NETLISTS),$(call syn_netlist,$(design),$(GL_ZMAX)))
GL_RESET_LIMIT ?= 1h
GL_RESET = $(GL_WORK)/reset/nh_gl_reset_tb

.PHONY: gl-test gl-reset gl-netlists gl-cells

gl-cells: syn-flow-home
	@test $(words $(GL_CELLS) $(GL_FLOPS)) -eq 5 || \
	  { echo "error: the ASAP7 cell models are not all in $(GL_CELL_DIR)" >&2; exit 1; }

gl-netlist-%: syn-flow-home
	$(call SYN_FLOW,$*,$(GL_ZMAX)) $(call syn_netlist,$*,$(GL_ZMAX))

gl-netlists: $(addprefix gl-netlist-,$(GL_NETLISTS))

# The check passes only on its own result line, so a run that stops early fails.
gl-reset: gl-cells gl-netlists
	mkdir -p $(dir $(GL_RESET))
	$(GL_SOURCES) --work $(dir $(GL_RESET)) --list $(GL_RESET).f
	iverilog -g2012 -s nh_gl_reset_tb -P nh_gl_reset_tb.ZMAX=$(GL_ZMAX) -o $(GL_RESET) \
	  -c $(GL_RESET).f dv/gl/nh_gl_reset_tb.v $(GL_CELLS) $(GL_FLOPS)
	timeout $(GL_RESET_LIMIT) vvp -n $(GL_RESET) > $(GL_RESET).log 2>&1; \
	  status=$$?; grep "^reset check" $(GL_RESET).log; test $$status -eq 0 && \
	  grep -q "^reset check: 0 unknown control outputs .*, pass$$" $(GL_RESET).log

# A group's test needs only its own netlists.
.SECONDEXPANSION:
gl-test-%: $(VENV_STAMP) gl-cells $$(addprefix gl-netlist-,$$(GL_GROUP_$$*))
	test -n "$(GL_GROUP_$*)"
	$(VENV)/bin/python dv/gl.py --zmax $(GL_ZMAX) --work $(GL_WORK)/$* --tests "$(GL_TESTS)" --seed $(SEED) \
	  --jobs $(JOBS) --cells $(GL_CELLS) dv/gl/nh_asap7_seq.v -- \
	  $(foreach design,$(GL_GROUP_$*),$(call syn_netlist,$(design),$(GL_ZMAX)))

gl-test:
	$(MAKE) -k gl-reset $(addprefix gl-test-,$(GL_GROUPS))

# Python environment
venv: $(VENV_STAMP)

$(VENV_STAMP):
	$(PYTHON) -m venv $(VENV)
	$(VENV)/bin/pip install --quiet --no-cache-dir $(PIP_PACKAGES)
	touch $@

clean:
	rm -rf $(BUILD)/elab $(BUILD)/sim_zmax* $(BUILD)/sim_co $(BUILD)/sim_dc_zmax* $(BUILD)/syn $(BUILD)/mutants \
	  $(BUILD)/blocks $(BUILD)/ci $(BUILD)/coverage $(BUILD)/gl
