# Tile cache and read manager unit test

TCACHE_BUILD := build/unit/tcache
TCACHE_SOURCES := \
  rtl/tmk_pkg.sv \
  rtl/tmk_ram_sp.sv \
  rtl/tmk_rd.sv \
  rtl/tmk_fifo.sv \
  rtl/tmk_tcache_tag.sv \
  rtl/tmk_tcache_miss.sv \
  rtl/tmk_tcache_data.sv \
  rtl/tmk_tcache.sv \
  dv/unit/tcache/tb_tcache.sv

# Named seeds: each runs the whole directed and random sequence
TCACHE_SEED_MAIN := 11
TCACHE_SEED_SECOND := 4093

UNIT_TESTS += unit-tcache

.PHONY: unit-tcache
unit-tcache: $(TCACHE_BUILD)/Vtb_tcache
	$(TCACHE_BUILD)/Vtb_tcache +verilator+rand+reset+2 +verilator+seed+$(TCACHE_SEED_MAIN) \
	  +seed=$(TCACHE_SEED_MAIN)
	$(TCACHE_BUILD)/Vtb_tcache +verilator+rand+reset+2 +verilator+seed+$(TCACHE_SEED_SECOND) \
	  +seed=$(TCACHE_SEED_SECOND)

$(TCACHE_BUILD)/Vtb_tcache: $(TCACHE_SOURCES) dv/unit/tcache/unit.mk
	mkdir -p $(TCACHE_BUILD)
	verilator --binary --timing --assert --x-initial unique --x-assign unique \
	  -Wno-fatal -Wno-lint -Wno-style -O2 -j 2 \
	  --top-module tb_tcache -Mdir $(TCACHE_BUILD) -o Vtb_tcache $(TCACHE_SOURCES)
