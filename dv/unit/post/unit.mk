# Post-processing unit test: tmk_post with an AXI write memory and a behavioural model
POST_SOURCES := \
	rtl/tmk_pkg.sv \
	rtl/tmk_ram_sp.sv \
	rtl/tmk_fifo.sv \
	rtl/tmk_post_delay.sv \
	rtl/tmk_post_lr.sv \
	rtl/tmk_post_median.sv \
	rtl/tmk_post_plane.sv \
	rtl/tmk_post_write.sv \
	rtl/tmk_post.sv \
	dv/unit/post/tb_post.sv

# Named seeds: each runs every frame of the list with its own results and memory timing
POST_SEED_FIRST := 7
POST_SEED_SECOND := 3001

$(eval $(call tmk_unit,post,tb_post,$(POST_SOURCES),$(POST_SEED_FIRST) $(POST_SEED_SECOND)))
