# Line-buffer and census unit test: tmk_lbuf with tmk_cwgt against a behavioural model
LBUF_SOURCES := \
	rtl/tmk_pkg.sv \
	rtl/tmk_ram_sp.sv \
	rtl/tmk_fifo.sv \
	rtl/tmk_lbuf_ring.sv \
	rtl/tmk_lbuf.sv \
	rtl/tmk_cwgt_census.sv \
	rtl/tmk_cwgt_vweight.sv \
	rtl/tmk_cwgt_hweight.sv \
	rtl/tmk_cwgt.sv \
	dv/unit/lbuf/tb_lbuf.sv

# Named seeds: each runs the whole frame list, the stalls aimed at row and
# frame ends, and the aborts and resets with a column held, with its own
# scenes and stalls
LBUF_SEED_FIRST := 1
LBUF_SEED_SECOND := 2
LBUF_SEED_THIRD := 3

$(eval $(call tmk_unit,lbuf,tb_lbuf,$(LBUF_SOURCES),$(LBUF_SEED_FIRST) $(LBUF_SEED_SECOND) $(LBUF_SEED_THIRD),\
	--timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style))
