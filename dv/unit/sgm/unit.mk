# SGM unit test: tmk_sgm against the path sum of the reference model
SGM_SOURCES := \
	rtl/tmk_pkg.sv \
	rtl/tmk_ram_sp.sv \
	rtl/tmk_fifo.sv \
	rtl/tmk_credit_fifo.sv \
	rtl/tmk_skid.sv \
	rtl/tmk_sgm_left.sv \
	rtl/tmk_sgm_prefetch.sv \
	rtl/tmk_sgm_path.sv \
	rtl/tmk_sgm_in.sv \
	rtl/tmk_sgm_out.sv \
	rtl/tmk_sgm.sv \
	dv/unit/sgm/tb_sgm.sv

# The testbench reads S from the model library through DPI
SGM_CPP := $(CURDIR)/dv/unit/sgm/tb_sgm_model.cpp $(CURDIR)/dv/model/tmk_model.cpp
SGM_FLAGS := -CFLAGS -I$(CURDIR)/dv/model

# Named seeds: each runs the whole frame list with its own costs, penalties and pacing
SGM_SEED_FIRST := 5
SGM_SEED_SECOND := 1213

$(eval $(call tmk_unit,sgm,tb_sgm,$(SGM_SOURCES) $(SGM_CPP),$(SGM_SEED_FIRST) $(SGM_SEED_SECOND),$(SGM_FLAGS)))

$(BUILD)/unit/sgm/Vtb_sgm: dv/model/tmk_model.h
