# Mesh unit test

MESH_BUILD := build/unit/mesh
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

UNIT_TESTS += unit-mesh

.PHONY: unit-mesh
unit-mesh: $(MESH_BUILD)/Vtb_mesh
	$(MESH_BUILD)/Vtb_mesh +verilator+rand+reset+2 +verilator+seed+$(MESH_SEED_MAIN) \
	  +seed=$(MESH_SEED_MAIN)
	$(MESH_BUILD)/Vtb_mesh +verilator+rand+reset+2 +verilator+seed+$(MESH_SEED_SECOND) \
	  +seed=$(MESH_SEED_SECOND)

$(MESH_BUILD)/Vtb_mesh: $(MESH_SOURCES) dv/unit/mesh/unit.mk
	mkdir -p $(MESH_BUILD)
	verilator --binary --timing --assert --x-initial unique --x-assign unique \
	  -Wno-fatal -Wno-lint -Wno-style -O2 -j 2 \
	  --top-module tb_mesh -Mdir $(MESH_BUILD) -o Vtb_mesh $(MESH_SOURCES)

# Remap unit test, kept beside the mesh test as the other half of the front end

REMAP_BUILD := build/unit/remap
REMAP_SOURCES := \
  rtl/tmk_pkg.sv \
  rtl/tmk_fifo.sv \
  rtl/tmk_remap_interp.sv \
  rtl/tmk_remap.sv \
  dv/unit/mesh/tb_remap.sv

# Named seeds: each runs the whole sequence
REMAP_SEED_MAIN := 31
REMAP_SEED_SECOND := 6151

UNIT_TESTS += unit-remap

.PHONY: unit-remap
unit-remap: $(REMAP_BUILD)/Vtb_remap
	$(REMAP_BUILD)/Vtb_remap +verilator+rand+reset+2 +verilator+seed+$(REMAP_SEED_MAIN) \
	  +seed=$(REMAP_SEED_MAIN)
	$(REMAP_BUILD)/Vtb_remap +verilator+rand+reset+2 +verilator+seed+$(REMAP_SEED_SECOND) \
	  +seed=$(REMAP_SEED_SECOND)

$(REMAP_BUILD)/Vtb_remap: $(REMAP_SOURCES) dv/unit/mesh/unit.mk
	mkdir -p $(REMAP_BUILD)
	verilator --binary --timing --assert --x-initial unique --x-assign unique \
	  -Wno-fatal -Wno-lint -Wno-style -O2 -j 2 \
	  --top-module tb_remap -Mdir $(REMAP_BUILD) -o Vtb_remap $(REMAP_SOURCES)
