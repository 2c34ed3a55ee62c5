# Mesh unit test
MESH_SOURCES := \
	rtl/tmk_pkg.sv \
	rtl/tmk_ram_sp.sv \
	rtl/tmk_fifo.sv \
	rtl/tmk_mesh_fetch.sv \
	rtl/tmk_mesh_column.sv \
	rtl/tmk_mesh_pixel.sv \
	rtl/tmk_mesh_camera.sv \
	rtl/tmk_mesh.sv \
	dv/unit/mesh/tb_mesh.sv

# Named seeds: each runs the whole directed and random sequence
MESH_SEED_MAIN := 23
MESH_SEED_SECOND := 7919

$(eval $(call tmk_unit,mesh,tb_mesh,$(MESH_SOURCES),$(MESH_SEED_MAIN) $(MESH_SEED_SECOND),\
	-Wno-fatal -Wno-lint -Wno-style))

# Remap unit test, kept beside the mesh test as the other half of the front end
REMAP_SOURCES := \
	rtl/tmk_pkg.sv \
	rtl/tmk_fifo.sv \
	rtl/tmk_remap_interp.sv \
	rtl/tmk_remap.sv \
	dv/unit/mesh/tb_remap.sv

# Named seeds: each runs the whole sequence
REMAP_SEED_MAIN := 31
REMAP_SEED_SECOND := 6151

$(eval $(call tmk_unit,remap,tb_remap,$(REMAP_SOURCES),$(REMAP_SEED_MAIN) $(REMAP_SEED_SECOND),\
	-Wno-fatal -Wno-lint -Wno-style))
