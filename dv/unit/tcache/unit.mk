# Tile cache and read manager unit test
TCACHE_SOURCES := \
	rtl/tmk_pkg.sv \
	rtl/tmk_ram_sp.sv \
	rtl/tmk_fifo.sv \
	rtl/tmk_rd.sv \
	rtl/tmk_tcache_tag.sv \
	rtl/tmk_tcache_miss.sv \
	rtl/tmk_tcache_data.sv \
	rtl/tmk_tcache_fifo.sv \
	rtl/tmk_tcache.sv \
	dv/unit/tcache/tb_tcache.sv

# Named seeds: each runs the whole directed and random sequence
TCACHE_SEED_MAIN := 11
TCACHE_SEED_SECOND := 4093

$(eval $(call tmk_unit,tcache,tb_tcache,$(TCACHE_SOURCES),$(TCACHE_SEED_MAIN) $(TCACHE_SEED_SECOND),\
	-Wno-fatal -Wno-lint -Wno-style))
