# Line-buffer and census unit test: tmk_lbuf with tmk_cwgt against a behavioural model
UNIT_TESTS += unit-lbuf

LBUF_BUILD := build/unit/lbuf
LBUF_SOURCES := \
	rtl/tmk_pkg.sv \
	rtl/tmk_ram_sp.sv \
	rtl/tmk_fifo.sv \
	rtl/tmk_lbuf_ring.sv \
	rtl/tmk_lbuf.sv \
	rtl/tmk_cwgt_census.sv \
	rtl/tmk_cwgt_weight.sv \
	rtl/tmk_cwgt.sv \
	dv/unit/lbuf/tb_lbuf.sv

# Named seeds: each runs the whole frame list with its own scenes and stalls
LBUF_SEED_FIRST := 1
LBUF_SEED_SECOND := 2

.PHONY: unit-lbuf
unit-lbuf: $(LBUF_BUILD)/Vtb_lbuf
	$(LBUF_BUILD)/Vtb_lbuf +verilator+rand+reset+2 +verilator+seed+$(LBUF_SEED_FIRST) +tb_seed=$(LBUF_SEED_FIRST)
	$(LBUF_BUILD)/Vtb_lbuf +verilator+rand+reset+2 +verilator+seed+$(LBUF_SEED_SECOND) +tb_seed=$(LBUF_SEED_SECOND)

$(LBUF_BUILD)/Vtb_lbuf: $(LBUF_SOURCES) dv/unit/lbuf/unit.mk
	mkdir -p $(LBUF_BUILD)
	verilator --binary --timing --assert -j 2 --timescale 1ns/1ps --x-initial unique --x-assign unique \
		-O2 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O1 -Wno-fatal -Wno-lint -Wno-style \
		--top-module tb_lbuf -Mdir $(LBUF_BUILD) -o Vtb_lbuf $(LBUF_SOURCES)
