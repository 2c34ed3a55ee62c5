# Selection unit test: tmk_sel against the behavioural model in the testbench
UNIT_TESTS += unit-sel

SEL_BUILD := build/unit/sel
SEL_SOURCES := \
	rtl/tmk_pkg.sv \
	rtl/tmk_sel_merge.sv \
	rtl/tmk_sel_tree.sv \
	rtl/tmk_fifo.sv \
	rtl/tmk_sel_finish.sv \
	rtl/tmk_sel_norm.sv \
	rtl/tmk_sel_ring.sv \
	rtl/tmk_sel.sv \
	dv/unit/sel/tb_sel.sv

# Named seeds: each runs every frame of the list with its own costs
SEL_SEED_FIRST := 11
SEL_SEED_SECOND := 2027

.PHONY: unit-sel
unit-sel: $(SEL_BUILD)/Vtb_sel
	$(SEL_BUILD)/Vtb_sel +verilator+rand+reset+2 +verilator+seed+$(SEL_SEED_FIRST) +seed=$(SEL_SEED_FIRST)
	$(SEL_BUILD)/Vtb_sel +verilator+rand+reset+2 +verilator+seed+$(SEL_SEED_SECOND) +seed=$(SEL_SEED_SECOND)

$(SEL_BUILD)/Vtb_sel: $(SEL_SOURCES) dv/unit/sel/unit.mk
	mkdir -p $(SEL_BUILD)
	verilator --binary --timing --assert -j 2 --x-initial unique --x-assign unique \
		-O2 --top-module tb_sel -Mdir $(SEL_BUILD) -o Vtb_sel $(SEL_SOURCES)
