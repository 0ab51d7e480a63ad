# Bharal-RTU layout settings for the OpenROAD flow

export PLATFORM = asap7

export DESIGN_NAME ?= bhr_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE = $(dir $(DESIGN_CONFIG))bhr_top.sdc

# Unit budgets for every design but the top, and the unit inputs that are ports of the top
export SDC_UNIT = $(if $(filter bhr_top,$(DESIGN_NAME)),0,1)
bhr_key_lint_TOP_INPUTS = ray_valid ray_data
bhr_ctx_lint_TOP_INPUTS = psel penable pwrite paddr pwdata pstrb pprot
bhr_hit_lint_TOP_INPUTS = hit_ready cand_ready verdict_valid verdict_data
bhr_mem_lint_TOP_INPUTS = m_axi_*
export SDC_TOP_INPUTS = $($(DESIGN_NAME)_TOP_INPUTS)

# Unit ports that meet other units, timed from the clock at a register of the unit
export SDC_FROM_TREE = 1

# Feed-through limit, tighter in the traversal scheduler, whose one feed-through has its own budget
bhr_sched_lint_FEED_THROUGH = 200
export SDC_FEED_THROUGH = $(or $($(DESIGN_NAME)_FEED_THROUGH),250)

# Floorplan, with a unit's own figures where it has them (the flow variant is the unit)
export CORE_UTILIZATION ?= $(or $($(FLOW_VARIANT)_CORE_UTILIZATION),40)
export PLACE_DENSITY ?= $(or $($(FLOW_VARIANT)_PLACE_DENSITY),0.60)

# Keep 10 um beside the vertical edges of each macro, along which its pins lie, so that the wires to
# them have room
export MACRO_PLACE_HALO = 10 4

# The sort-only hit unit has 9,619 port bits on 833 square micrometres of cells, so its die is sized
# for the pins
hit_sort_CORE_UTILIZATION = 5

# Place a pin on every track, because units have more ports than their area gives room for
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Place the ports of a unit's feed-through together. In the sort-only bin manager the pin placer put
# ctx_abort on the bottom edge and head_count on the top, 569 um apart, and the 250 ps feed-through
# between them missed by 72.7 ps after every repair.
bin_sort_FEED_THROUGH_PINS = ctx_abort* head_count*
export FEED_THROUGH_PINS = $($(FLOW_VARIANT)_FEED_THROUGH_PINS)
export PRE_IO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))pin_groups.tcl

# Macros of the RAM wrappers, which have no GDS in the platform
MACRO_LEFS = $(sort $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef) \
  $(wildcard $(PLATFORM_DIR)/lef/fakeregfile*.lef))

# The stock abstract of fakeregfile_128x64 puts its M4 power stripes too close to its pins for any
# wire to reach them within the M4 spacing rules. The flow reads a corrected copy instead, written
# outside the repository by syn/macro_abstracts.py, and stops if that copy can't be made.
CORRECTED_LEF_PARENT ?= $(or $(TMPDIR),/tmp)/bharal-rtu-lef
CORRECTED_LEF_DIR := $(shell python3 $(dir $(DESIGN_CONFIG))macro_abstracts.py \
  --lef-dir $(or $(FLOW_HOME),$(dir $(firstword $(MAKEFILE_LIST))))/platforms/$(PLATFORM)/lef --parent $(CORRECTED_LEF_PARENT))
ifneq ($(.SHELLSTATUS),0)
  $(error the corrected macro abstracts could not be written)
endif
CORRECTED_LEFS = $(wildcard $(CORRECTED_LEF_DIR)/*.lef)
export ADDITIONAL_LEFS = $(filter-out $(addprefix %/,$(notdir $(CORRECTED_LEFS))),$(MACRO_LEFS)) \
  $(CORRECTED_LEFS)
export ADDITIONAL_LIBS = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram*.lib) \
  $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeregfile*.lib))
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Repair hold with 10 ps to spare, because no repair follows detailed routing. Detailed routing of the
# box tester took about 13 ps from the hold paths between its slab stages, so it keeps 25 ps. In the
# key generator routing took 8.8 ps from the ray delay line, which left 1.2 ps, so it keeps 20 ps. In the
# sort-only bin manager at its full store, routing left one path from ray_data to the intake register
# 0.64 ps short of hold with 10 ps, so it keeps 20 ps.
box_HOLD_SLACK_MARGIN = 25
key_HOLD_SLACK_MARGIN = 20
bin_sort_HOLD_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = $(or $($(FLOW_VARIANT)_HOLD_SLACK_MARGIN),10)

# Repair hold at the RAM macros with more to spare where routing takes more than HOLD_SLACK_MARGIN
# there. In the sort-only bin manager, routing took 13 to 24 ps of hold slack at the write-data pins
# of the store's fakeram7_256x256 macros, whose library asks 50 ps of hold. The margin is added to
# the hold uncertainty of the macro clock pins before global routing and taken off again before the
# final reports, which check hold with the uncertainty of the constraints. It is not added before
# the clock tree, because the tree builder, which looks at hold, then built a tree with latencies of
# 200 to 545 ps (439 to 460 ps without the margin), where the port budgets assume a balanced tree.
# The full build's bin manager has the same macros, and without the margin one of their write-data
# pins missed hold by 1.6 ps after routing.
bin_sort_MACRO_HOLD_REPAIR_MARGIN = 30
bin_full_MACRO_HOLD_REPAIR_MARGIN = 30
export MACRO_HOLD_REPAIR_MARGIN = $(or $($(FLOW_VARIANT)_MACRO_HOLD_REPAIR_MARGIN),0)
export PRE_GLOBAL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))macro_hold_margin.tcl
export PRE_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))macro_hold_check.tcl

# Setup at the slow corner, hold at the fast corner, unrouted and open nets and gaps in the constraints,
# after the flow's final report
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))corner_report.tcl
