# Aggregation unit test: tmk_vagg into tmk_hagg against V, H, Sv and Wt computed in the testbench
UNIT_TESTS += unit-agg

AGG_BUILD := $(BUILD)/unit/agg
AGG_SOURCES := \
	rtl/tmk_pkg.sv \
	rtl/tmk_ram_sp.sv \
	rtl/tmk_fifo.sv \
	rtl/tmk_credit_fifo.sv \
	rtl/tmk_vagg_delay.sv \
	rtl/tmk_vagg_lane.sv \
	rtl/tmk_vagg_issue.sv \
	rtl/tmk_vagg_out.sv \
	rtl/tmk_vagg.sv \
	rtl/tmk_hagg_lane.sv \
	rtl/tmk_hagg_slot.sv \
	rtl/tmk_hagg_out.sv \
	rtl/tmk_hagg.sv \
	dv/unit/agg/tb_agg.sv

# Named seeds: each runs the directed frames, the abort and twelve random shapes
AGG_SEED_FIRST := 1
AGG_SEED_SECOND := 7

.PHONY: unit-agg
unit-agg: $(AGG_BUILD)/Vtb_agg
	$(AGG_BUILD)/Vtb_agg +verilator+rand+reset+2 +verilator+seed+$(AGG_SEED_FIRST) +tb_seed=$(AGG_SEED_FIRST)
	$(AGG_BUILD)/Vtb_agg +verilator+rand+reset+2 +verilator+seed+$(AGG_SEED_SECOND) +tb_seed=$(AGG_SEED_SECOND)

# The unrolled lanes give a large model, so the C++ is built without optimization: the build
# takes a third of the time and each run stays under 20 s
$(AGG_BUILD)/Vtb_agg: $(AGG_SOURCES) dv/unit/agg/unit.mk
	mkdir -p $(AGG_BUILD)
	verilator --binary --timing --assert -j 2 --x-initial unique --x-assign unique \
		-Wno-fatal -Wno-lint -Wno-style -O2 -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 \
		-MAKEFLAGS OPT_GLOBAL=-O0 --top-module tb_agg -Mdir $(AGG_BUILD) -o Vtb_agg $(AGG_SOURCES)
