# OpenROAD flow configuration for one unit of Temuka-SDE on ASAP7.
# The same file serves every unit; UNIT selects the top module.
UNIT ?= tmk_regs
TMK_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = tmk_$(UNIT)

# Package first, then every source of the synthesis build; the flow keeps only
# what the selected top needs
export VERILOG_FILES = $(addprefix $(TMK_ROOT)/,$(shell grep -v '^//' $(TMK_ROOT)/syn/tmk_syn.f))
export SDC_FILE = $(TMK_ROOT)/syn/pnr/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Every fakeram shape the RAM wrapper may pick
FAKERAMS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_128x64 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28
export ADDITIONAL_LEFS = $(foreach r,$(FAKERAMS),$(PLATFORM_DIR)/lef/$(r).lef)
export ADDITIONAL_LIBS = $(foreach r,$(FAKERAMS),$(PLATFORM_DIR)/lib/NLDM/$(r).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# The instance of tmk_top that each unit, lane or part stands for. The flow
# and make synth UNIT=<module> take the parameters of that instance from the
# RTL (tools/pnr_params.py, read at the end of this file), and refuse a unit
# that is not listed here. The whole units are listed for make synth only.
PNR_INSTANCE_tmk_regs = tmk_top.u_regs
PNR_INSTANCE_tmk_rd = tmk_top.u_rd
PNR_INSTANCE_tmk_top_read_skid = tmk_top.u_read_skid
PNR_INSTANCE_tmk_top_packet_skid = tmk_top.u_packet_skid
PNR_INSTANCE_tmk_mesh = tmk_top.u_mesh
PNR_INSTANCE_tmk_tcache_tag = tmk_top.u_tcache_left.u_tag
PNR_INSTANCE_tmk_tcache_data = tmk_top.u_tcache_left.u_data
PNR_INSTANCE_tmk_tcache_miss = tmk_top.u_tcache_left.u_miss
PNR_INSTANCE_tmk_tcache_fifo = tmk_top.u_tcache_left.u_fifo
PNR_INSTANCE_tmk_remap = tmk_top.u_remap
PNR_INSTANCE_tmk_lbuf = tmk_top.u_lbuf
PNR_INSTANCE_tmk_cwgt_census = tmk_top.u_cwgt.u_census
PNR_INSTANCE_tmk_cwgt_vweight = tmk_top.u_cwgt.u_vweight
PNR_INSTANCE_tmk_cwgt_hweight = tmk_top.u_cwgt.u_hweight
PNR_INSTANCE_tmk_vagg_issue = tmk_top.u_vagg.u_issue
PNR_INSTANCE_tmk_vagg_delay = tmk_top.u_vagg.u_delay
PNR_INSTANCE_tmk_vagg_lane = tmk_top.u_vagg.gen_lane[0].u_lane
PNR_INSTANCE_tmk_vagg_out = tmk_top.u_vagg.u_out
PNR_INSTANCE_tmk_hagg_slot = tmk_top.u_hagg.u_slot
PNR_INSTANCE_tmk_hagg_lane = tmk_top.u_hagg.gen_lane[0].u_lane
PNR_INSTANCE_tmk_hagg_weight_lane = tmk_top.u_hagg.u_weight_lane
PNR_INSTANCE_tmk_hagg_out = tmk_top.u_hagg.u_out
PNR_INSTANCE_tmk_sgm_in = tmk_top.u_sgm.u_in
PNR_INSTANCE_tmk_sgm_left = tmk_top.u_sgm.u_left
PNR_INSTANCE_tmk_sgm_path1 = tmk_top.u_sgm.gen_path[1].u_path
PNR_INSTANCE_tmk_sgm_path2 = tmk_top.u_sgm.gen_path[2].u_path
PNR_INSTANCE_tmk_sgm_path3 = tmk_top.u_sgm.gen_path[3].u_path
PNR_INSTANCE_tmk_sgm_out = tmk_top.u_sgm.u_out
PNR_INSTANCE_tmk_sel_head = tmk_top.u_sel.u_head
PNR_INSTANCE_tmk_sel_tree = tmk_top.u_sel.u_tree
PNR_INSTANCE_tmk_sel_best = tmk_top.u_sel.u_best
PNR_INSTANCE_tmk_sel_finish = tmk_top.u_sel.u_finish
PNR_INSTANCE_tmk_sel_norm = tmk_top.u_sel.u_norm
PNR_INSTANCE_tmk_sel_ring = tmk_top.u_sel.u_ring
PNR_INSTANCE_tmk_sel_output = tmk_top.u_sel.u_output
PNR_INSTANCE_tmk_post_lr = tmk_top.u_post.u_lr
PNR_INSTANCE_tmk_post_median = tmk_top.u_post.u_median
PNR_INSTANCE_tmk_post_plane = tmk_top.u_post.u_disp_plane
PNR_INSTANCE_tmk_post_write = tmk_top.u_post.u_write
PNR_INSTANCE_tmk_tcache = tmk_top.u_tcache_left
PNR_INSTANCE_tmk_cwgt = tmk_top.u_cwgt
PNR_INSTANCE_tmk_vagg = tmk_top.u_vagg
PNR_INSTANCE_tmk_hagg = tmk_top.u_hagg
PNR_INSTANCE_tmk_sgm = tmk_top.u_sgm
PNR_INSTANCE_tmk_sel = tmk_top.u_sel
PNR_INSTANCE_tmk_post = tmk_top.u_post

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The total-weight lane of tmk_hagg is tmk_hagg_lane with one group. It goes
# by a name of its own here, so that its run folder and results are apart from
# those of the sixteen disparity lanes.
ifeq ($(UNIT),tmk_hagg_weight_lane)
export DESIGN_NAME = tmk_hagg_lane
endif

# The three upper paths of tmk_sgm are one module with the path as its
# parameter. Each goes by a name of its own, so that the runs stay apart.
ifneq ($(filter $(UNIT),tmk_sgm_path1 tmk_sgm_path2 tmk_sgm_path3),)
export DESIGN_NAME = tmk_sgm_path
# The first run of path 1 ended in global routing with 60 edges overflowing by
# one track each, in the standard-cell channels among its 25 macros, whose
# 3,800 um2 of cells sit beside 57,600 um2 of macros. The flow reserved 25% of
# every layer there, and its report asked for 12%. Path units therefore reserve
# 15% (tmk_sgm_path_route.tcl, read at floorplan in place of the platform's
# script) and may still end global routing with congestion, leaving the rest to
# the detailed router, whose DRC count is checked. The placement density stays
# at the shared value, because the macro placer takes it as its target, and at
# 0.40 it left a 1.1 um channel between macros that the power grid could not
# repair (PDN-0179).
export FASTROUTE_TCL = $(TMK_ROOT)/syn/pnr/tmk_sgm_path_route.tcl
# With a 2 um halo the macro placer left channels between macros that the power
# grid could not repair (PDN-0179 on paths 2 and 3, also at 30% utilization), or
# too few sites for the cells among them (DPL-0036 on path 2), and path 1 still
# overflowed in global routing. With 4 um all three route globally without
# overflow, and their detailed routing runs out of memory (README known issues).
export MACRO_PLACE_HALO = 4 4
# With the placer's macros, every 256x256 pin edge faced another macro 8 um
# away or the die edge, and the detailed router's memory grew without bound.
# The macros now stand by hand in two back-to-back pairs of columns with a
# 24 um channel on every pin edge (tmk_sgm_path_macros.tcl), and the die is
# sized to that floorplan.
export DIE_AREA = 0 0 210 580
export CORE_AREA = 1.08 1.08 208.92 578.92
export MACRO_PLACEMENT_TCL = $(TMK_ROOT)/syn/pnr/tmk_sgm_path_macros.tcl
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 -verbose \
  -allow_congestion
endif

# The right-column delay of tmk_vagg has three 256x256 macros, placed by hand
# like those of the path units, on a die sized to them
ifeq ($(UNIT),tmk_vagg_delay)
export DIE_AREA = 0 0 174 146
export CORE_AREA = 1.08 1.08 172.92 144.92
export MACRO_PLACEMENT_TCL = $(TMK_ROOT)/syn/pnr/tmk_vagg_delay_macros.tcl
endif

# The column packet passes through tmk_top_packet_skid twice, 3,454 pins in
# all, while at the shared utilization its die edge would have about 3,220 pin
# slots at the placer's two-track spacing. At 20% it has about 4,500. The
# input register of tmk_sel_head holds a whole group, 1,568 pins against about
# 1,260 slots at 40%.
ifneq ($(filter $(UNIT),tmk_top_packet_skid tmk_sel_head),)
export CORE_UTILIZATION = 20
endif

# tmk_sgm_in has 607 pins against 564 slots at 40%
ifeq ($(UNIT),tmk_sgm_in)
export CORE_UTILIZATION = 30
endif

# tmk_vagg_issue takes the whole column packet, 2,018 pins against about 1,930
# slots at 40%
ifeq ($(UNIT),tmk_vagg_issue)
export CORE_UTILIZATION = 30
endif

# tmk_lbuf is almost all macro area. Its banks are placed by hand in columns
# with a standard-cell channel on every pin edge (tmk_lbuf_macros.tcl), and the
# die is sized to that floorplan: eight aggregation pairs and two census pairs
# of columns with their channels across, four 166.6 um tiers of aggregation
# banks with a 30 um band above and below.
ifeq ($(UNIT),tmk_lbuf)
export DIE_AREA = 0 0 630 752
export CORE_AREA = 1.08 1.08 628.92 750.92
export MACRO_PLACEMENT_TCL = $(TMK_ROOT)/syn/pnr/tmk_lbuf_macros.tcl
# The routed clock reaches the column registers up to about 300 ps after the
# bank hold registers that feed them, and the routed wires took the fourth
# attempt about 105 ps below its clock-tree hold slack at BC. The clock-tree
# repair of this unit therefore fixes hold to 150 ps.
export HOLD_SLACK_MARGIN = 150
endif

# A die given by its area takes no utilization
ifeq ($(DIE_AREA),)
export CORE_UTILIZATION ?= 40
endif
export PLACE_DENSITY ?= 0.55
# The incremental repair after global routing makes this flow version stop in
# detailed routing (DRT-9419) after a far-missed clock, so it is skipped
export SKIP_INCREMENTAL_REPAIR = 1
# Hold is therefore repaired at the clock tree only, on estimated wires. The
# routed wires took flop-to-macro hold of tmk_post_median 7 ps negative at BC,
# so the clock-tree repair fixes hold to 20 ps instead of 0.
export HOLD_SLACK_MARGIN ?= 20

# Figures for tools/pnr_check.py, written after the flow's own final report
export POST_FINAL_REPORT_TCL = $(TMK_ROOT)/syn/pnr/report.tcl

# Parameters of the unit's instance, where they differ from its defaults
ifeq ($(PNR_INSTANCE_$(UNIT)),)
$(error $(UNIT) has no instance of tmk_top listed in syn/pnr/config.mk)
endif
export VERILOG_TOP_PARAMS := $(shell python3 $(TMK_ROOT)/tools/pnr_params.py $(TMK_ROOT) $(DESIGN_NAME) \
  '$(PNR_INSTANCE_$(UNIT))')
ifneq ($(.SHELLSTATUS),0)
$(error the parameters of $(UNIT) could not be read from $(PNR_INSTANCE_$(UNIT)))
endif
