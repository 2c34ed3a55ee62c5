# Post-processing unit test: tmk_post with an AXI write memory and a behavioural model
UNIT_TESTS += unit-post

POST_BUILD := build/unit/post
POST_SOURCES := \
	rtl/tmk_pkg.sv \
	rtl/tmk_ram_sp.sv \
	rtl/tmk_fifo.sv \
	rtl/tmk_post_delay.sv \
	rtl/tmk_post_lr.sv \
	rtl/tmk_post_median.sv \
	rtl/tmk_post_plane.sv \
	rtl/tmk_post.sv \
	dv/unit/post/tb_post.sv

# Named seeds: each runs every frame of the list with its own results and memory timing
POST_SEED_FIRST := 7
POST_SEED_SECOND := 3001

.PHONY: unit-post
unit-post: $(POST_BUILD)/Vtb_post
	$(POST_BUILD)/Vtb_post +verilator+rand+reset+2 +verilator+seed+$(POST_SEED_FIRST) +seed=$(POST_SEED_FIRST)
	$(POST_BUILD)/Vtb_post +verilator+rand+reset+2 +verilator+seed+$(POST_SEED_SECOND) +seed=$(POST_SEED_SECOND)

$(POST_BUILD)/Vtb_post: $(POST_SOURCES) dv/unit/post/unit.mk
	mkdir -p $(POST_BUILD)
	verilator --binary --timing --assert -j 2 --x-initial unique --x-assign unique \
		-O2 --top-module tb_post -Mdir $(POST_BUILD) -o Vtb_post $(POST_SOURCES)
