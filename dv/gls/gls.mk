# Gate-level checks of the synthesized tmk_top, outside CI:
#   make netlist-x     Icarus, reset from an unknown state, control outputs known
#   make netlist-test  the Verilator harness on the whole netlist, top-level tests
#
# Both take the linked netlist of make synth. It is synthesized when missing,
# and never rebuilt when the RTL changes, so run make synth after an RTL change.
# GLS_NETLIST may name another linked netlist of tmk_top.
GLS_DIR := $(BUILD)/gls
GLS_SYNTH_NETLIST := $(BUILD)/synth/tmk_top/netlist.v
GLS_NETLIST ?= $(GLS_SYNTH_NETLIST)
GLS_NETLIST_DEPENDENCY := $(if $(filter $(GLS_SYNTH_NETLIST),$(GLS_NETLIST)),$(GLS_NETLIST),$(wildcard $(GLS_NETLIST)))
GLS_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
GLS_CELLS := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v))
GLS_TIME := /usr/bin/time -v

# Part modules of make netlist-x whose outputs are driven unknown instead of
# simulated, a regular expression on the module name. With the gates and UDPs
# of the ASAP7 models an unknown input never makes an output known, so a pass
# with parts left unknown holds for the whole netlist. The 33 aggregation lanes
# hold about 1 million of the 1.44 million cells, and Icarus needs about 6.5 kB
# for every cell, so the whole netlist (GLS_X_UNKNOWN=) takes about 10 GB.
GLS_X_UNKNOWN ?= tmk_[vh]agg_lane

# Tests of make netlist-test, one in each mode, and their wall-clock limit in
# seconds. A second run with other tests reuses the build.
GLS_TESTS ?= path_16x16_d16 sgm_16x16_d16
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

# The netlist of each target and the parts left unknown are recorded, so that
# a change of either prepares the netlist again
$(GLS_X_DIR)/netlist.path: GLS_PREP_UNKNOWN = $(GLS_X_UNKNOWN)
$(GLS_TEST_DIR)/netlist.path: GLS_PREP_UNKNOWN =

$(GLS_X_DIR)/netlist.path $(GLS_TEST_DIR)/netlist.path: gls-force
	@mkdir -p $(@D)
	@echo "$(abspath $(GLS_NETLIST)) $(GLS_PREP_UNKNOWN)" | cmp -s - $@ \
	  || echo "$(abspath $(GLS_NETLIST)) $(GLS_PREP_UNKNOWN)" > $@

# Netlist copy of make netlist-x with the top renamed, the tmk_top port shim
# and the macro models
$(GLS_X_DIR)/prep.done: $(GLS_NETLIST_DEPENDENCY) $(GLS_X_DIR)/netlist.path dv/gls/gls_prep.py
	@rm -f $@
	@[ -f "$(GLS_NETLIST)" ] || { echo "gls: FAIL $(GLS_NETLIST) missing"; exit 1; }
	@[ -n "$(GLS_CELLS)" ] || { echo "gls: FAIL ASAP7 cell models missing under $(FLOW_HOME)"; exit 1; }
	python3 dv/gls/gls_prep.py $(GLS_NETLIST) $(GLS_X_DIR) $(if $(GLS_X_UNKNOWN),'$(GLS_X_UNKNOWN)')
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

# The harness of make harness on the whole netlist. Verilator needs about
# 21 kB for every cell, and its hierarchical mode, which parses the whole
# netlist again for every block, went past 11 GB. So every part below the glue
# of tmk_top is verilated on its own as a library (--lib-create), children
# first, and serves all instances of its module. The glue and the harness are
# then verilated against the libraries. Verilator and the C++ compile of each
# run as two steps, so that their memory does not add up, and a step is
# stopped when its process tree passes GLS_MEMORY gigabytes.
GLS_MEMORY ?= 4
GLS_BUILD_JOBS ?= 2
GLS_PARTS_DIR := $(GLS_TEST_DIR)/parts
# The C++ is compiled without optimization (GLS_OPT), because the compile of
# the parts takes longer than the run of a small test.
GLS_OPT ?= -O0
GLS_MAKEFLAGS := OPT_FAST=$(GLS_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(GLS_OPT)
GLS_LIBRARY_FLAGS := --cc --threads 1 --x-initial unique --x-assign unique -Wno-fatal -Wno-style \
  -CFLAGS "-std=c++17 $(GLS_OPT)"
GLS_FLAGS := $(subst -std=c++17 -O1 ,-std=c++17 $(GLS_OPT) , \
  $(filter-out --build -j $(HARNESS_BUILD_JOBS),$(HARNESS_VFLAGS))) -Wno-style
# The cover points of SGM mode in tmk_tb_cover read signals inside u_sgm,
# which the netlist does not keep. The netlist build collects no cover, so a
# stand-in that only takes the frame cover calls of the harness is bound instead.
GLS_HARNESS_SV := $(filter-out dv/harness/tmk_tb_cover.sv,$(HARNESS_SV)) dv/gls/tmk_gls_cover.sv
gls_comma := ,
gls_space := $(subst ,, )

$(GLS_HARNESS_BIN): $(GLS_NETLIST_DEPENDENCY) $(GLS_TEST_DIR)/netlist.path $(GLS_DIR)/cells_liberty.v \
  dv/gls/gls_parts.py dv/gls/gls_prep.py $(GLS_HARNESS_SV) $(HARNESS_CPP) $(HARNESS_HDR) $(MODEL_CPP) $(MODEL_HDR) \
  rtl/tmk_pkg.sv dv/gls/gls.mk
	@rm -rf $@ $(GLS_PARTS_DIR) $(GLS_TEST_DIR)/obj $(GLS_TEST_DIR)/build.txt
	@[ -f "$(GLS_NETLIST)" ] || { echo "netlist-test: FAIL $(GLS_NETLIST) missing"; exit 1; }
	@date +%s > $(GLS_TEST_DIR)/build.start
	@python3 dv/gls/gls_parts.py prep $(GLS_NETLIST) $(GLS_PARTS_DIR) | tee $(GLS_TEST_DIR)/build.txt; \
	  [ $${PIPESTATUS[0]} -eq 0 ] || exit 1
	@while read library; do dir=$(GLS_PARTS_DIR)/$$library; \
	  python3 dv/gls/gls_parts.py run $$dir.usage $(GLS_MEMORY) -- nice -n 10 $(VERILATOR) $(GLS_LIBRARY_FLAGS) \
	    --lib-create $$library --top-module $$library --Mdir $$dir -f $$dir.f $(GLS_DIR)/cells_liberty.v \
	    > $$dir.log 2>&1 \
	  && python3 dv/gls/gls_parts.py run $$dir.compile.usage $(GLS_MEMORY) -- nice -n 10 $(MAKE) \
	    --no-print-directory -C $$dir -f V$$library.mk -j $(GLS_BUILD_JOBS) $(GLS_MAKEFLAGS) >> $$dir.log 2>&1 \
	  || { grep -E "%Error|error|gls-parts" $$dir.log | head -20; \
	    echo "netlist-test: FAIL library $$library, $$(cat $$dir.usage $$dir.compile.usage 2>/dev/null)"; exit 1; }; \
	  echo "netlist-test: library $$library, Verilator $$(cut -d' ' -f1-8 $$dir.usage)," \
	    "C++ $$(cut -d' ' -f1-8 $$dir.compile.usage)" | tee -a $(GLS_TEST_DIR)/build.txt; \
	done < $(GLS_PARTS_DIR)/libraries.txt
	@python3 dv/gls/gls_parts.py run $(GLS_TEST_DIR)/verilate.usage $(GLS_MEMORY) -- \
	  nice -n 10 $(VERILATOR) $(GLS_FLAGS) --Mdir $(GLS_TEST_DIR)/obj -o $(abspath $@) \
	  rtl/tmk_pkg.sv -f $(GLS_PARTS_DIR)/sources.f $(GLS_DIR)/cells_liberty.v $(GLS_HARNESS_SV) \
	  $(addprefix $(CURDIR)/,$(HARNESS_CPP) $(MODEL_CPP)) > $(GLS_TEST_DIR)/verilate.log 2>&1 \
	  || { grep -E "%Error|gls-parts" $(GLS_TEST_DIR)/verilate.log | head -20; \
	    echo "netlist-test: FAIL Verilator, $$(cat $(GLS_TEST_DIR)/verilate.usage)"; exit 1; }
	@# A netlist port whose width differs from the struct that tmk_tb connects
	@! grep "%Warning-WIDTH.*tmk_tb.sv.*port connection" $(GLS_TEST_DIR)/verilate.log \
	  || { echo "netlist-test: FAIL port width, see $(GLS_TEST_DIR)/verilate.log"; exit 1; }
	@# Every design module must come from the netlist. Verilator would find a
	@# missing one in rtl/ (-Irtl), so the files that each build read are checked.
	@cat $(GLS_PARTS_DIR)/*/V*__verFiles.dat $(GLS_TEST_DIR)/obj/Vtmk_tb__verFiles.dat > $(GLS_TEST_DIR)/read.txt
	@[ $$(grep -c "^C " $(GLS_TEST_DIR)/read.txt) -eq $$(( $$(wc -l < $(GLS_PARTS_DIR)/libraries.txt) + 1 )) ] \
	  || { echo "netlist-test: FAIL source lists of the builds missing, see $(GLS_TEST_DIR)/read.txt"; exit 1; }
	@! grep "^S .*rtl/" $(GLS_TEST_DIR)/read.txt | grep -v '"rtl/tmk_pkg.sv"$$' \
	  || { echo "netlist-test: FAIL RTL of the design read"; exit 1; }
	@python3 dv/gls/gls_parts.py run $(GLS_TEST_DIR)/compile.usage $(GLS_MEMORY) -- \
	  nice -n 10 $(MAKE) --no-print-directory -C $(GLS_TEST_DIR)/obj -f Vtmk_tb.mk -j $(GLS_BUILD_JOBS) \
	  $(GLS_MAKEFLAGS) > $(GLS_TEST_DIR)/compile.log 2>&1 \
	  || { grep -E "error" $(GLS_TEST_DIR)/compile.log | head -20; \
	    echo "netlist-test: FAIL C++ compile, $$(cat $(GLS_TEST_DIR)/compile.usage)"; exit 1; }
	@echo "netlist-test: harness, Verilator $$(cut -d' ' -f1-8 $(GLS_TEST_DIR)/verilate.usage)," \
	  "C++ $$(cut -d' ' -f1-8 $(GLS_TEST_DIR)/compile.usage)" | tee -a $(GLS_TEST_DIR)/build.txt
	@echo "netlist-test: build $$(( $$(date +%s) - $$(cat $(GLS_TEST_DIR)/build.start) )) s wall" \
	  | tee -a $(GLS_TEST_DIR)/build.txt

netlist-test: $(GLS_HARNESS_BIN)
	@rm -rf $(GLS_TEST_DIR)/logs $(GLS_TEST_DIR)/run.log
	@$(GLS_TIME) -o $(GLS_TEST_DIR)/run.time nice -n 10 $(GLS_HARNESS_BIN) $(GLS_RUN_ARGS) \
	  --logs $(GLS_TEST_DIR)/logs --only $(subst $(gls_space),$(gls_comma),$(strip $(GLS_TESTS))) \
	  > $(GLS_TEST_DIR)/run.log 2>&1; \
	  status=$$?; cat $(GLS_TEST_DIR)/run.log; [ $$status -eq 0 ] \
	  && grep -q "^top-level tests: $(words $(GLS_TESTS)) passed, 0 failed" $(GLS_TEST_DIR)/run.log \
	  || { echo "netlist-test: FAIL $(GLS_TESTS)"; exit 1; }
	@echo "netlist-test: PASS $(GLS_TESTS), run $(call gls_usage,$(GLS_TEST_DIR)/run.time)"
