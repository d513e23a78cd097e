# OpenROAD flow configuration for Niihau-FEC and its units

DESIGN_NAME ?= nh_top
ZMAX ?= 64

export DESIGN_NAME
export DESIGN_NICKNAME = $(DESIGN_NAME)_z$(ZMAX)
export NH_ZMAX = $(ZMAX)
export PLATFORM = asap7

NH_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
NH_RTL := $(NH_ROOT)/rtl

# source lists
# An entry is relative to the list that names it, as with -F, so a unit list
# included from nh_top.f names its files relative to rtl/.
nh_list = $(if $(1),$(if $(wildcard $(1)),,$(error missing source list $(1))) \
    $(foreach entry,$(shell awk '$$1 == "-F" { print "@" $$2 } \
    $$1 ~ /\.s?v$$/ { print $$1 }' $(1)),$(if $(filter @%,$(entry)), \
    $(call nh_list,$(dir $(1))$(patsubst @%,%,$(entry))), \
    $(abspath $(dir $(1))$(entry)))))

NH_UNIT := $(word 2,$(subst _, ,$(DESIGN_NAME)))
NH_COMMON := $(shell awk '$$1 ~ /\.s?v$$/ { print $$1 }' $(NH_RTL)/nh_top.f)
NH_COMMON := $(filter $(NH_RTL)/common/%,$(abspath $(addprefix $(NH_RTL)/,$(NH_COMMON))))

ifeq ($(DESIGN_NAME),nh_top)
  NH_SOURCES := $(call nh_list,$(NH_RTL)/nh_top.f)
else ifneq ($(filter dc ig,$(NH_UNIT)),)
  # The column slices take their rotator from the code table unit. A decoder
  # or ingest part reads only the files of the modules under it, found from the
  # instance lines, so an edit elsewhere in the unit leaves its netlist current.
  NH_PART_FILES := $(NH_COMMON) $(call nh_list,$(NH_RTL)/nh_$(NH_UNIT).f) \
      $(if $(filter dc,$(NH_UNIT)),$(call nh_list,$(NH_RTL)/nh_ct.f))
  nh_file = $(filter %/$(1).v,$(NH_PART_FILES))
  nh_under = $(sort $(1) $(foreach child,$(shell sed -n 's/^ *\(nh_[a-z0-9_]*\) .*/\1/p' \
      $(call nh_file,$(1))),$(call nh_under,$(child))))
  NH_SOURCES := $(foreach module,$(call nh_under,$(DESIGN_NAME)),$(call nh_file,$(module)))
else ifneq ($(wildcard $(NH_RTL)/nh_$(NH_UNIT).f),)
  NH_SOURCES := $(NH_COMMON) $(call nh_list,$(NH_RTL)/nh_$(NH_UNIT).f)
else
  $(error no source list rtl/nh_$(NH_UNIT).f for $(DESIGN_NAME))
endif

# Macro models stay out of synthesis, because the flow takes those cells
# from the macro Liberty files and black-boxes them.
NH_SOURCES := $(sort $(filter-out $(NH_RTL)/macros/%,$(NH_SOURCES)))
NH_MISSING := $(filter-out $(wildcard $(NH_SOURCES)),$(NH_SOURCES))
ifneq ($(NH_MISSING),)
  $(error missing sources: $(NH_MISSING))
endif

export VERILOG_FILES = $(NH_SOURCES)
export VERILOG_INCLUDE_DIRS = $(NH_RTL)/include

# A sub-module without a ZMAX parameter (nh_ro_age) runs at its defaults
NH_TOP_FILE := $(filter %/$(DESIGN_NAME).v,$(NH_SOURCES))
ifneq ($(shell grep -l "parameter ZMAX" $(NH_TOP_FILE) /dev/null),)
  export VERILOG_TOP_PARAMS = ZMAX $(ZMAX)
endif
export SDC_FILE = $(NH_ROOT)/syn/nh_top.sdc

# black boxes
# The decoder takes its sub-units, ingest its write path and load parts, and the
# top its units, as black boxes timed through models written from their own
# netlists at the same ZMAX. Only timing reads the models. Synthesis keeps the
# black boxes from the front end, because slang hands each one the parameters
# of its RTL and a Liberty cell has none.
NH_DC_PARTS := nh_dc_col nh_dc_cng nh_dc_msg nh_dc_ctl nh_dc_load nh_dc_unload
NH_IG_PARTS := nh_ig_place nh_ig_write nh_ig_open nh_ig_rd
NH_TOP_UNITS := nh_gs nh_co nh_ig nh_dc nh_ct nh_sc nh_ro nh_rg

ifeq ($(DESIGN_NAME),nh_dc)
  NH_BLACKBOXES := $(NH_DC_PARTS)
else ifeq ($(DESIGN_NAME),nh_ig)
  NH_BLACKBOXES := $(NH_IG_PARTS)
else ifeq ($(DESIGN_NAME),nh_top)
  NH_BLACKBOXES := $(NH_TOP_UNITS)
endif

# NH_BOX_MODELS=0 leaves the models out, and timing then links the black
# boxes as empty cells.
NH_BOX_MODELS ?= 1
export NH_MODEL_DIR = $(WORK_HOME)/models
nh_models = $(if $(filter 0,$(NH_BOX_MODELS)),,$(foreach unit,$(NH_BLACKBOXES), \
    $(NH_MODEL_DIR)/$(unit)_z$(ZMAX)_$(1).lib))

export SYNTH_BLACKBOXES = $(NH_BLACKBOXES)

# The release registers of nh_top are identical flops, which synthesis would
# merge into one, so each instance of their wrapper keeps its hierarchy.
ifeq ($(DESIGN_NAME),nh_top)
  export SYNTH_KEEP_MODULES = $(foreach unit,$(patsubst nh_%,%,$(NH_TOP_UNITS)) top, \
      nh_rst_release$$nh_top.u_rst_release_$(unit))
endif
export ADDITIONAL_LIBS = $(NH_MACRO_LIBS)

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# The column slice keeps its posteriors (7,168 bits at ZMAX=256) in flops,
# because every slot's column is read and written in one cycle, and ingest's
# write queues are flops for the same reason. The flow's limit on arrays
# outside macros is raised to fit them.
export SYNTH_MEMORY_MAX_BITS = 16384

# The decoder, ingest and top are flattened around their black boxes, because
# the flow sizes kept modules and a black box has no size.
ifeq ($(NH_BLACKBOXES),)
  export SYNTH_HIERARCHICAL = 1
else
  export SYNTH_HIERARCHICAL = 0
endif

# An empty adder map skips the full-adder extraction, so adders are mapped
# as plain gates.
export ADDER_MAP_FILE =

# memory macros
NH_MACROS = fakeram7_64x256 fakeram7_256x256 fakeregfile_32x46 fakeregfile_128x64
NH_MACRO_LIBS = $(foreach macro,$(NH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export ADDITIONAL_LEFS = $(foreach macro,$(NH_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(NH_MACRO_LIBS) $(call nh_models,WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(NH_MACRO_LIBS) $(call nh_models,BC)

# The final report gives one worst slack over both corners, so each corner
# is reported on its own after it.
export POST_FINAL_REPORT_TCL = $(NH_ROOT)/syn/nh_corners.tcl

# floorplan
# Pin-limited parts get dies sized for their pins rather than their cells:
# the check node has about 2,100 ports for 9,000 cells, and at 40 % the load
# and unload engines' 17,678 and 8,732 pins do not fit on the die's edge.
# The message memory gets a die for its macro floorplan (two rows of tile
# groups, each 96.5 by 97.6 um), placed by syn/nh_msg_macros.tcl.
# Its global placement runs without the routability mode, whose loop
# inflated only about 2 % of the cell area per round and did not end within
# an hour. Without it, placement converged in 375 iterations and legalized,
# and global route left no overflow.
ifeq ($(DESIGN_NAME),nh_dc_msg)
  export DIE_AREA = 0 0 660 260
  export CORE_AREA = 10 10 650 250
  export MACRO_PLACEMENT_TCL = $(NH_ROOT)/syn/nh_msg_macros.tcl
  export GPL_ROUTABILITY_DRIVEN = 0
else ifeq ($(DESIGN_NAME),nh_dc_cnode)
  export CORE_UTILIZATION ?= 25
else ifeq ($(DESIGN_NAME),nh_dc_load)
  export CORE_UTILIZATION ?= 1.2
else ifeq ($(DESIGN_NAME),nh_dc_unload)
  export CORE_UTILIZATION ?= 7
else
  export CORE_UTILIZATION ?= 40
endif
export PLACE_DENSITY ?= 0.60

# timing repair
# Hold repair aims past zero, a stricter target than the constraints',
# because the repair before global route times estimated wires. The decoder
# control's first layout ended 5.4 ps short at the fast corner once routed,
# and the code table's repair stopped at +0.05 ps. Every module repairs with
# the library's hold buffers (syn/nh_repair.tcl).
export PRE_CTS_TCL = $(NH_ROOT)/syn/nh_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(NH_ROOT)/syn/nh_repair.tcl
ifeq ($(DESIGN_NAME),nh_dc_ctl)
  export NH_MAX_BUFFER_PERCENT = 60
  export HOLD_SLACK_MARGIN = 15
else
  export NH_MAX_BUFFER_PERCENT = 20
  export HOLD_SLACK_MARGIN = 10
endif
