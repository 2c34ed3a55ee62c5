# Selection unit test: tmk_sel against the behavioural model in the testbench (ASW
# mode) and the reference model through DPI (SGM mode)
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

SEL_CPP := $(CURDIR)/dv/unit/sel/tb_sel_model.cpp $(CURDIR)/dv/model/tmk_model.cpp
SEL_FLAGS := -CFLAGS -I$(CURDIR)/dv/model

# Named seeds: each runs every frame of the list, in both modes, with its own
# costs. The third was added with the SGM frames and draws their penalties anew.
SEL_SEED_FIRST := 11
SEL_SEED_SECOND := 2027
SEL_SEED_SGM := 604

$(eval $(call tmk_unit,sel,tb_sel,$(SEL_SOURCES) $(SEL_CPP),$(SEL_SEED_FIRST) $(SEL_SEED_SECOND) $(SEL_SEED_SGM),$(SEL_FLAGS)))

$(BUILD)/unit/sel/Vtb_sel: dv/model/tmk_model.h
