# Top-level Verilator harness, included from the repository Makefile (paths are
# relative to the repository root)

HARNESS_DIR   ?= $(BUILD)/harness
HARNESS_BIN   := $(HARNESS_DIR)/tmk_harness
HARNESS_RTL   ?= -f rtl/tmk.f
HARNESS_JOBS  ?= $(or $(TEST_JOBS),2)
# Parallel C++ compiles of the Verilator build
HARNESS_BUILD_JOBS ?= $(or $(BUILD_JOBS),4)
HARNESS_ONLY  ?=
# Tests that start first, the longest first
HARNESS_FIRST := accuracy_320x240_d64,offset_accuracy_o128,offset_throughput_vertical,offset_throughput_identity,mesh_throughput_vertical,path_throughput_identity,sgm_throughput_vertical,sgm_throughput_identity,path_1280x48_d128_random,random_draw_108_w320_d128,random_draw_107
VERILATOR     ?= verilator

HARNESS_SV    := dv/harness/tmk_tb.sv dv/harness/tmk_tb_cover.sv
HARNESS_RTL_FILES := $(shell sed -e 's://.*::' rtl/tmk.f) $(HARNESS_SV)
HARNESS_CPP   := $(wildcard dv/harness/tb_*.cpp)
HARNESS_HDR   := $(wildcard dv/harness/tb_*.h)
# The model library, without the model's own tools and tests
MODEL_CPP     := $(addprefix dv/model/,tmk_model.cpp tmk_model_double.cpp tmk_accuracy.cpp tmk_scene.cpp)
MODEL_HDR     := $(wildcard dv/model/*.h)

# No -march=native. The C++ is compiled at -O1 because -O2 multiplies the
# build time of the large generated code several times over without running
# the tests faster. One thread, no trace and unoptimized setup code keep the
# CI build short.
HARNESS_VFLAGS := --cc --exe --build -j $(HARNESS_BUILD_JOBS) --threads 1 \
	--top-module tmk_tb --prefix Vtmk_tb \
	--assert --x-initial unique --x-assign unique \
	-Wno-fatal -Irtl \
	-CFLAGS "-std=c++17 -O1 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/harness" \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: harness test-top full-frame full-frame-sgm full-frame-offset

harness: $(HARNESS_BIN)

$(HARNESS_BIN): $(HARNESS_RTL_FILES) $(HARNESS_CPP) $(HARNESS_HDR) $(MODEL_CPP) $(MODEL_HDR) dv/harness/harness.mk
	@mkdir -p $(HARNESS_DIR)
	$(VERILATOR) $(HARNESS_VFLAGS) --Mdir $(HARNESS_DIR)/obj -o $(abspath $(HARNESS_BIN)) \
		$(HARNESS_RTL) $(HARNESS_SV) \
		$(addprefix $(CURDIR)/,$(HARNESS_CPP) $(MODEL_CPP))

# Runs dv/tests/list. Known issues are reported and do not fail the target.
# Tests whose feature is not built are reported as not run and fail it.
test-top: $(HARNESS_BIN)
	$(HARNESS_BIN) --list dv/tests/list --features dv/tests/features.txt \
		--known dv/tests/known_issues.txt --logs $(HARNESS_DIR)/logs \
		--jobs $(HARNESS_JOBS) --first $(HARNESS_FIRST) \
		$(if $(HARNESS_ONLY),--only $(HARNESS_ONLY))

TOP_TESTS += test-top

# One full-size frame, outside CI, in ASW mode and in SGM mode at the reset penalties
FULL_FRAME_ARGS := --width 1280 --height 800 --ndisp 128 --scene mixed --left-mesh radial --right-mesh radial \
	--memory random --seed 11

full-frame: $(HARNESS_BIN)
	$(HARNESS_BIN) --name full_frame $(FULL_FRAME_ARGS)

full-frame-sgm: $(HARNESS_BIN)
	$(HARNESS_BIN) --name full_frame_sgm $(FULL_FRAME_ARGS) --set SGM_CTRL=0x00020001

# One full-size frame at o = 128 on a scene whose disparities run from 128 to 255
full-frame-offset: $(HARNESS_BIN)
	$(HARNESS_BIN) --name full_frame_offset $(FULL_FRAME_ARGS) --disparity-base 128 --set SEARCH_OFFSET=128
