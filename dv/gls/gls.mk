# Gate-level checks of the synthesized tmk_top, outside CI:
#   make netlist-x     Icarus, reset from an unknown state, control outputs known
#   make netlist-test  the Verilator harness on the netlist, one top-level test
#   make netlist-test-parts  the same harness with one group of netlist parts at
#                      a time in the RTL of tmk_top
#
# Both take the linked netlist of make synth. It is synthesized when missing,
# and never rebuilt when the RTL changes, so run make synth after an RTL change.
# GLS_NETLIST may name another linked netlist of tmk_top.
GLS_DIR := $(BUILD)/gls
GLS_SYNTH_NETLIST := $(BUILD)/synth/tmk_top/netlist.v
GLS_NETLIST ?= $(GLS_SYNTH_NETLIST)
GLS_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
GLS_CELLS := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v))
GLS_TIME := /usr/bin/time -v

# Part modules of make netlist-x whose outputs are driven unknown instead of
# simulated, a regular expression on the module name. With the gates and UDPs
# of the ASAP7 models an unknown input never makes an output known, so a pass
# with parts left unknown holds for the whole netlist. The 33 aggregation lanes
# hold about 1 million of the 1.5 million cells, and Icarus needs about 6.5 kB
# for every cell, so the whole netlist (GLS_X_UNKNOWN=) takes about 10 GB.
GLS_X_UNKNOWN ?= tmk_[vh]agg_lane

# Test of make netlist-test and its wall-clock limit in seconds
GLS_TEST ?= path_16x16_d16
GLS_WALL ?= 14400
GLS_RUN_ARGS = --list dv/tests/list --features dv/tests/features.txt --known dv/tests/known_issues.txt \
  --jobs 1 --wall $(GLS_WALL)

GLS_X_DIR := $(GLS_DIR)/x
GLS_TEST_DIR := $(GLS_DIR)/test
GLS_HARNESS_BIN := $(GLS_TEST_DIR)/tmk_harness

# Wall clock and peak memory from a /usr/bin/time -v report
gls_usage = $$(awk -F': ' '/Elapsed/ {print $$2}' $(1)), \
  $$(awk '/Maximum resident/ {printf "%.2f GB", $$NF / 1048576}' $(1))

.PHONY: netlist-x netlist-test gls-force

$(GLS_SYNTH_NETLIST):
	$(MAKE) --no-print-directory synth-netlist UNIT=tmk_top

# Netlist copy with the top renamed, the tmk_top port shim and the macro
# models, one for each target. The netlist and the parts left unknown are
# recorded, so that a change of either prepares the copy again.
$(GLS_X_DIR)/prep.done $(GLS_X_DIR)/netlist.path: GLS_PREP_UNKNOWN = $(GLS_X_UNKNOWN)
$(GLS_TEST_DIR)/prep.done $(GLS_TEST_DIR)/netlist.path: GLS_PREP_UNKNOWN =

$(GLS_X_DIR)/netlist.path $(GLS_TEST_DIR)/netlist.path: gls-force
	@mkdir -p $(@D)
	@echo "$(abspath $(GLS_NETLIST)) $(GLS_PREP_UNKNOWN)" | cmp -s - $@ \
	  || echo "$(abspath $(GLS_NETLIST)) $(GLS_PREP_UNKNOWN)" > $@

$(GLS_X_DIR)/prep.done $(GLS_TEST_DIR)/prep.done: %/prep.done: \
  $(if $(filter $(GLS_SYNTH_NETLIST),$(GLS_NETLIST)),$(GLS_NETLIST),$(wildcard $(GLS_NETLIST))) \
  %/netlist.path dv/gls/gls_prep.py
	@rm -f $@
	@[ -f "$(GLS_NETLIST)" ] || { echo "gls: FAIL $(GLS_NETLIST) missing"; exit 1; }
	@[ -n "$(GLS_CELLS)" ] || { echo "gls: FAIL ASAP7 cell models missing under $(FLOW_HOME)"; exit 1; }
	python3 dv/gls/gls_prep.py $(GLS_NETLIST) $* $(if $(GLS_PREP_UNKNOWN),'$(GLS_PREP_UNKNOWN)')
	@touch $@

# The cells written inline from their own models
$(GLS_X_DIR)/netlist_gates.v: $(GLS_X_DIR)/prep.done dv/gls/gls_inline.py
	@rm -f $@
	python3 dv/gls/gls_inline.py $(GLS_X_DIR)/netlist.v $@.tmp $(GLS_CELLS) && mv $@.tmp $@

# tmk_tb with its struct packing written out as plain Verilog for Icarus. Its
# assertions and their default clocking are left out.
$(GLS_X_DIR)/tmk_tb.v: $(GLS_X_DIR)/prep.done dv/harness/tmk_tb.sv rtl/tmk_pkg.sv
	@rm -f $@
	@yosys -q -l $(GLS_X_DIR)/tmk_tb.log -p "read_verilog -lib $(GLS_X_DIR)/tmk_top.v; \
	  read_slang -D SYNTHESIS --ignore-assertions --ignore-timing rtl/tmk_pkg.sv dv/harness/tmk_tb.sv --top tmk_tb; \
	  hierarchy -check -top tmk_tb; proc; opt_clean; write_verilog -noattr $@" > /dev/null 2>&1 \
	  || { tail -20 $(GLS_X_DIR)/tmk_tb.log; echo "netlist-x: FAIL tmk_tb translation"; exit 1; }

netlist-x: $(GLS_X_DIR)/tmk_tb.v $(GLS_X_DIR)/netlist_gates.v
	@rm -f $(GLS_X_DIR)/reset.vvp $(GLS_X_DIR)/reset.log
	@echo "netlist-x: $(GLS_NETLIST), $$(wc -l < $(GLS_X_DIR)/stubbed.txt) parts left unknown"
	@$(GLS_TIME) -o $(GLS_X_DIR)/reset_compile.time nice -n 10 iverilog -g2012 -o $(GLS_X_DIR)/reset.vvp \
	  -s tmk_gls_reset_tb dv/gls/tmk_gls_reset_tb.v $(GLS_X_DIR)/tmk_tb.v \
	  $(GLS_X_DIR)/tmk_top.v $(GLS_X_DIR)/netlist_gates.v $(GLS_X_DIR)/fakeram.v $(GLS_CELLS) \
	  > $(GLS_X_DIR)/reset_compile.log 2>&1 \
	  || { grep -v "ifnone with an edge-sensitive path\|Timing checks are not supported" \
	    $(GLS_X_DIR)/reset_compile.log | tail -20; echo "netlist-x: FAIL iverilog"; exit 1; }
	@# A netlist port whose width differs from the struct that tmk_tb connects
	@! grep "of module tmk_top expects" $(GLS_X_DIR)/reset_compile.log || { echo "netlist-x: FAIL port width"; exit 1; }
	@$(GLS_TIME) -o $(GLS_X_DIR)/reset_run.time nice -n 10 vvp -n $(GLS_X_DIR)/reset.vvp > $(GLS_X_DIR)/reset.log 2>&1; \
	  status=$$?; grep "^netlist-x:" $(GLS_X_DIR)/reset.log | head -40; \
	  [ $$status -eq 0 ] || { tail -20 $(GLS_X_DIR)/reset.log; echo "netlist-x: FAIL vvp exit $$status"; exit 1; }
	@grep -q "^netlist-x: PASS" $(GLS_X_DIR)/reset.log || { echo "netlist-x: FAIL (see $(GLS_X_DIR)/reset.log)"; exit 1; }
	@echo "netlist-x: iverilog $(call gls_usage,$(GLS_X_DIR)/reset_compile.time)," \
	  "vvp $(call gls_usage,$(GLS_X_DIR)/reset_run.time)"

# ASAP7 cells written from their Liberty functions for Verilator
$(GLS_DIR)/cells_liberty.v: dv/gls/gls_cells.tcl
	@mkdir -p $(@D)
	@rm -f $@
	@GLS_LIB_DIR=$(GLS_LIB_DIR) GLS_CELLS_OUT=$@ yosys -q -l $(@D)/cells_liberty.log -c dv/gls/gls_cells.tcl \
	  > /dev/null 2>&1 || { tail -20 $(@D)/cells_liberty.log; echo "gls: FAIL cell models"; exit 1; }

# The harness of make harness, built on the netlist. Every part module is
# verilated on its own (--hierarchical, the parts carry hier_block), because
# Verilator needs about 24 kB for every cell and the whole netlist at once
# would take several times the memory of the machine. The first pass still
# reads the whole netlist, and it went past 2.7 GB in under a minute.
GLS_BUILD_JOBS ?= 2
GLS_VFLAGS := $(subst --build -j $(HARNESS_BUILD_JOBS) ,--build -j $(GLS_BUILD_JOBS) ,$(HARNESS_VFLAGS)) \
  --hierarchical -Wno-style

$(GLS_HARNESS_BIN): $(GLS_TEST_DIR)/prep.done $(GLS_DIR)/cells_liberty.v $(HARNESS_SV) $(HARNESS_CPP) \
  $(HARNESS_HDR) $(MODEL_CPP) $(MODEL_HDR) rtl/tmk_pkg.sv dv/gls/gls.mk
	@rm -f $@
	@echo "netlist-test: building the harness on $(GLS_NETLIST)"
	@$(GLS_TIME) -o $(GLS_TEST_DIR)/build.time nice -n 10 $(VERILATOR) $(GLS_VFLAGS) --Mdir $(GLS_TEST_DIR)/obj \
	  -o $(CURDIR)/$@ rtl/tmk_pkg.sv $(GLS_TEST_DIR)/tmk_top.v $(GLS_TEST_DIR)/netlist.v $(GLS_TEST_DIR)/fakeram.v \
	  $(GLS_DIR)/cells_liberty.v $(HARNESS_SV) $(addprefix $(CURDIR)/,$(HARNESS_CPP) $(MODEL_CPP)) \
	  > $(GLS_TEST_DIR)/build.log 2>&1 \
	  || { grep -E "%Error|error:" $(GLS_TEST_DIR)/build.log | head -20; tail -5 $(GLS_TEST_DIR)/build.log; \
	    echo "netlist-test: FAIL harness build"; exit 1; }
	@# A netlist port whose width differs from the struct that tmk_tb connects
	@! grep "%Warning-WIDTH.*tmk_tb.sv.*port connection" $(GLS_TEST_DIR)/build.log \
	  || { rm -f $@; echo "netlist-test: FAIL port width, see $(GLS_TEST_DIR)/build.log"; exit 1; }
	@echo "netlist-test: build $(call gls_usage,$(GLS_TEST_DIR)/build.time)"

netlist-test: $(GLS_HARNESS_BIN)
	@$(GLS_TIME) -o $(GLS_TEST_DIR)/run.time $(GLS_HARNESS_BIN) $(GLS_RUN_ARGS) --logs $(GLS_TEST_DIR)/logs \
	  --only $(GLS_TEST) | tee $(GLS_TEST_DIR)/run.log; \
	  [ $${PIPESTATUS[0]} -eq 0 ] || { echo "netlist-test: FAIL $(GLS_TEST)"; exit 1; }
	@grep -q "^top-level tests: 1 passed, 0 failed" $(GLS_TEST_DIR)/run.log \
	  || { echo "netlist-test: FAIL $(GLS_TEST) did not pass"; exit 1; }
	@echo "netlist-test: PASS $(GLS_TEST), run $(call gls_usage,$(GLS_TEST_DIR)/run.time)"

# make netlist-test-parts runs the tests of GLS_PARTS_TESTS once for every
# group of parts of the linked netlist, with that group in place of its RTL and
# the rest of tmk_top in RTL. The groups are packed from the cell counts of the
# parts, and each build is stopped when its process tree passes
# GLS_PARTS_MEMORY gigabytes. Verilator took 0.53 GB for the RTL with 14,808
# netlist cells and 1.10 GB with 41,690, about 21 kB a cell over 0.27 GB, so
# 100,000 cells stay near 2.4 GB. A part that synthesis mapped once for several
# instances (the lanes of tmk_vagg and tmk_hagg) runs at all of them.
# make netlist-test-part GLS_PART=<n> runs group n alone.
GLS_PARTS_DIR := $(GLS_DIR)/parts
GLS_PARTS_GROUPS ?= $(GLS_PARTS_DIR)/groups.txt
GLS_PARTS_CELLS ?= 100000
GLS_PARTS_MEMORY ?= 3
GLS_PART ?= 1
# The test of make netlist-test leaves the left-right check, the median,
# refinement and the mesh off and runs 16 levels only, so a second test with
# every feature on runs on the same build.
GLS_PARTS_TESTS ?= $(GLS_TEST) full_radial_random_census
gls_comma := ,
gls_space := $(subst ,, )
GLS_PART_DIR = $(GLS_PARTS_DIR)/group$(GLS_PART)
# Verilator and the C++ compile run as two steps, so that their memory does not
# add up. The C++ is compiled without optimization (GLS_PARTS_OPT), because the
# compile of a group takes far longer than its run of the small test.
GLS_PARTS_OPT ?= -O0
GLS_PARTS_FLAGS := $(subst -std=c++17 -O1 ,-std=c++17 $(GLS_PARTS_OPT) , \
  $(filter-out --build -j $(HARNESS_BUILD_JOBS),$(HARNESS_VFLAGS))) -Wno-style
GLS_PARTS_MAKEFLAGS := OPT_FAST=$(GLS_PARTS_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(GLS_PARTS_OPT)
# A part that synthesis mapped once for several instances is verilated once as
# a library, because Verilator would schedule each of its instances on its own.
# The hierarchical mode of Verilator does the same, but its first pass stays
# resident with the whole group parsed and took 1.8 GB for one vertical lane.
GLS_LIBRARY_FLAGS := --cc --threads 1 --x-initial unique --x-assign unique -Wno-fatal -Wno-style \
  -CFLAGS "-std=c++17 $(GLS_PARTS_OPT)"

.PHONY: netlist-test-parts netlist-test-part

$(GLS_PARTS_DIR)/groups.txt: $(if $(filter $(GLS_SYNTH_NETLIST),$(GLS_NETLIST)),$(GLS_NETLIST)) \
  dv/gls/gls_parts.py dv/gls/gls.mk
	@mkdir -p $(@D)
	@[ -f "$(GLS_NETLIST)" ] || { echo "netlist-test-parts: FAIL $(GLS_NETLIST) missing"; exit 1; }
	@python3 dv/gls/gls_parts.py plan $(GLS_NETLIST) $(GLS_PARTS_CELLS) $@.tmp > $(@D)/plan.log \
	  || { cat $(@D)/plan.log; exit 1; }
	@mv $@.tmp $@
	@cat $(@D)/plan.log

# One group: sources, Verilator, C++ compile, the test, then the check that
# every shim sat at the instance it was made for
netlist-test-part: $(GLS_PARTS_GROUPS) $(GLS_DIR)/cells_liberty.v
	@rm -rf $(GLS_PART_DIR)
	@python3 dv/gls/gls_parts.py prep $(GLS_NETLIST) $(GLS_PARTS_GROUPS) $(GLS_PART) $(GLS_PART_DIR)
	@while read library; do dir=$(GLS_PART_DIR)/$$library; \
	  python3 dv/gls/gls_parts.py run $$dir.usage $(GLS_PARTS_MEMORY) -- nice -n 10 $(VERILATOR) $(GLS_LIBRARY_FLAGS) \
	    --lib-create $$library --top-module $$library --Mdir $$dir $$dir.v $(GLS_PART_DIR)/fakeram.v \
	    $(GLS_DIR)/cells_liberty.v > $$dir.log 2>&1 \
	  && python3 dv/gls/gls_parts.py run $$dir.compile.usage $(GLS_PARTS_MEMORY) -- nice -n 10 $(MAKE) \
	    --no-print-directory -C $$dir -f V$$library.mk -j $(GLS_BUILD_JOBS) $(GLS_PARTS_MAKEFLAGS) >> $$dir.log 2>&1 \
	  || { grep -E "%Error|error|gls-parts" $$dir.log | head -20; \
	    echo "netlist-test-part: FAIL group $(GLS_PART) library $$library, $$(cat $$dir.usage $$dir.compile.usage 2>/dev/null)"; exit 1; }; \
	  echo "netlist-test-part: library $$library, Verilator $$(cut -d' ' -f1-8 $$dir.usage)," \
	    "C++ $$(cut -d' ' -f1-8 $$dir.compile.usage)"; \
	done < $(GLS_PART_DIR)/libraries.txt
	@python3 dv/gls/gls_parts.py run $(GLS_PART_DIR)/verilate.usage $(GLS_PARTS_MEMORY) -- \
	  nice -n 10 $(VERILATOR) $(GLS_PARTS_FLAGS) --Mdir $(GLS_PART_DIR)/obj -o $(CURDIR)/$(GLS_PART_DIR)/tmk_harness \
	  -f $(GLS_PART_DIR)/sources.f $(GLS_DIR)/cells_liberty.v $(HARNESS_SV) \
	  $(addprefix $(CURDIR)/,$(HARNESS_CPP) $(MODEL_CPP)) > $(GLS_PART_DIR)/verilate.log 2>&1 \
	  || { grep -E "%Error|gls-parts" $(GLS_PART_DIR)/verilate.log | head -20; \
	    echo "netlist-test-part: FAIL group $(GLS_PART) Verilator, $$(cat $(GLS_PART_DIR)/verilate.usage)"; exit 1; }
	@python3 dv/gls/gls_parts.py run $(GLS_PART_DIR)/compile.usage $(GLS_PARTS_MEMORY) -- \
	  nice -n 10 $(MAKE) --no-print-directory -C $(GLS_PART_DIR)/obj -f Vtmk_tb.mk -j $(GLS_BUILD_JOBS) \
	  $(GLS_PARTS_MAKEFLAGS) > $(GLS_PART_DIR)/compile.log 2>&1 \
	  || { grep -E "error" $(GLS_PART_DIR)/compile.log | head -20; \
	    echo "netlist-test-part: FAIL group $(GLS_PART) C++ compile, $$(cat $(GLS_PART_DIR)/compile.usage)"; exit 1; }
	@$(GLS_TIME) -o $(GLS_PART_DIR)/run.time nice -n 10 $(GLS_PART_DIR)/tmk_harness $(GLS_RUN_ARGS) \
	  --logs $(GLS_PART_DIR)/logs --only $(subst $(gls_space),$(gls_comma),$(strip $(GLS_PARTS_TESTS))) \
	  > $(GLS_PART_DIR)/run.log 2>&1; \
	  status=$$?; cat $(GLS_PART_DIR)/run.log; [ $$status -eq 0 ] \
	  && grep -q "^top-level tests: $(words $(GLS_PARTS_TESTS)) passed, 0 failed" $(GLS_PART_DIR)/run.log \
	  || { echo "netlist-test-part: FAIL group $(GLS_PART) $(GLS_PARTS_TESTS)," \
	    "Verilator $$(cut -d' ' -f1-8 $(GLS_PART_DIR)/verilate.usage), C++ $$(cut -d' ' -f1-8 $(GLS_PART_DIR)/compile.usage)"; \
	    exit 1; }
	@python3 dv/gls/gls_parts.py check $(GLS_PART_DIR) $(GLS_PART_DIR)/logs/$(firstword $(GLS_PARTS_TESTS)).log
	@echo "netlist-test-part: PASS group $(GLS_PART) $(GLS_PARTS_TESTS), $$(cut -d' ' -f1 $(GLS_PART_DIR)/group.txt) cells," \
	  "Verilator $$(cut -d' ' -f1-8 $(GLS_PART_DIR)/verilate.usage), C++ $$(cut -d' ' -f1-8 $(GLS_PART_DIR)/compile.usage)"

# Every group in turn. A group that fails or cannot run fails the target, after
# the rest have run.
netlist-test-parts: $(GLS_PARTS_GROUPS) $(GLS_DIR)/cells_liberty.v
	@rm -f $(GLS_PARTS_DIR)/summary.txt
	@count=$$(grep -c . $(GLS_PARTS_GROUPS)); failed=0; \
	  for part in $$(seq 1 $$count); do \
	    $(MAKE) --no-print-directory netlist-test-part GLS_PART=$$part > $(GLS_PARTS_DIR)/group$$part.log 2>&1; \
	    status=$$?; \
	    result=$$(grep -E "^netlist-test-part: (PASS|FAIL)" $(GLS_PARTS_DIR)/group$$part.log | tail -1); \
	    [ $$status -eq 0 ] && echo "$$result" | grep -q PASS || { failed=$$((failed + 1)); \
	      echo "$$result" | grep -q FAIL \
	        || result="netlist-test-part: FAIL group $$part, see $(GLS_PARTS_DIR)/group$$part.log"; }; \
	    echo "$$result: $$(cut -d' ' -f2- $(GLS_PARTS_DIR)/group$$part/group.txt 2>/dev/null || sed -n $${part}p $(GLS_PARTS_GROUPS))" \
	      | tee -a $(GLS_PARTS_DIR)/summary.txt; \
	  done; \
	  [ $$failed -eq 0 ] || { echo "netlist-test-parts: FAIL $$failed of $$count groups"; exit 1; }; \
	  echo "netlist-test-parts: PASS $$count groups"
