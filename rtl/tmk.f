// Simulation and lint sources, package first
rtl/tmk_pkg.sv
rtl/tmk_ram_sp.sv
rtl/tmk_fifo.sv
rtl/tmk_credit_fifo.sv
rtl/tmk_regs.sv
rtl/tmk_rd.sv
rtl/tmk_mesh_camera.sv
rtl/tmk_mesh_column.sv
rtl/tmk_mesh_fetch.sv
rtl/tmk_mesh_pixel.sv
rtl/tmk_mesh.sv
rtl/tmk_tcache_data.sv
rtl/tmk_tcache_miss.sv
rtl/tmk_tcache_tag.sv
rtl/tmk_tcache_fifo.sv
rtl/tmk_tcache.sv
rtl/tmk_remap_interp.sv
rtl/tmk_remap.sv
rtl/tmk_lbuf_ring.sv
rtl/tmk_lbuf.sv
rtl/tmk_cwgt_census.sv
rtl/tmk_cwgt_vweight.sv
rtl/tmk_cwgt_hweight.sv
rtl/tmk_cwgt.sv
rtl/tmk_vagg_delay.sv
rtl/tmk_vagg_lane.sv
rtl/tmk_vagg_issue.sv
rtl/tmk_vagg_out.sv
rtl/tmk_vagg.sv
rtl/tmk_hagg_lane.sv
rtl/tmk_hagg_slot.sv
rtl/tmk_hagg_out.sv
rtl/tmk_hagg.sv
rtl/tmk_sgm_left.sv
rtl/tmk_sgm_prefetch.sv
rtl/tmk_sgm_path.sv
rtl/tmk_sgm_in.sv
rtl/tmk_sgm_out.sv
rtl/tmk_sgm.sv
rtl/tmk_sel_best.sv
rtl/tmk_sel_finish.sv
rtl/tmk_sel_head.sv
rtl/tmk_sel_merge.sv
rtl/tmk_sel_norm.sv
rtl/tmk_sel_output.sv
rtl/tmk_sel_ring.sv
rtl/tmk_sel_tree.sv
rtl/tmk_sel.sv
rtl/tmk_post_delay.sv
rtl/tmk_post_lr.sv
rtl/tmk_post_median.sv
rtl/tmk_post_plane.sv
rtl/tmk_post_write.sv
rtl/tmk_post.sv
rtl/tmk_skid.sv
rtl/tmk_top_packet_skid.sv
rtl/tmk_top_read_skid.sv
rtl/tmk_top.sv
