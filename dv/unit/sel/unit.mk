# Selection unit test: tmk_sel against the behavioural model in the testbench
SEL_SOURCES := \
	rtl/tmk_pkg.sv \
	rtl/tmk_fifo.sv \
	rtl/tmk_sel_merge.sv \
	rtl/tmk_sel_best.sv \
	rtl/tmk_sel_tree.sv \
	rtl/tmk_sel_finish.sv \
	rtl/tmk_sel_head.sv \
	rtl/tmk_sel_norm.sv \
	rtl/tmk_sel_ring.sv \
	rtl/tmk_sel_output.sv \
	rtl/tmk_sel.sv \
	dv/unit/sel/tb_sel.sv

# Named seeds: each runs every frame of the list with its own costs
SEL_SEED_FIRST := 11
SEL_SEED_SECOND := 2027

$(eval $(call tmk_unit,sel,tb_sel,$(SEL_SOURCES),$(SEL_SEED_FIRST) $(SEL_SEED_SECOND)))
