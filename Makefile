# Temuka-SDE build, lint, test and elaboration

SHELL := /bin/bash
.DEFAULT_GOAL := all

# Every output goes under BUILD, which the scripts get from their environment
BUILD := build
SEED ?= 1
BUILD_JOBS := $(shell n=$$(nproc); echo $$(( n > 4 ? 4 : n )))
# CI has the machine to itself, a shared machine takes two tests at a time
TEST_JOBS ?= $(if $(CI),4,2)
FORMAL_JOBS ?= $(TEST_JOBS)

# Verilator testbench build shared by unit and top-level tests. A test must
# exit non-zero on any failure and print MISMATCH for a data error and WATCHDOG
# for a hung run, so that make mutants can tell a kill from a crash.
# The C++ of a unit testbench is mostly its tasks, inlined at every call, so it
# is compiled at -Og. That builds most units in half the time of -O1 or -Os,
# which counts most in make mutants, where each table row builds one.
VERILATOR := verilator
UNIT_OPT := -MAKEFLAGS OPT_FAST=-Og -MAKEFLAGS OPT_SLOW=-Og -MAKEFLAGS OPT_GLOBAL=-Og
VERILATOR_SIM := $(VERILATOR) --binary --assert --x-initial unique --x-assign unique \
  -j $(BUILD_JOBS) -O2 -CFLAGS -Og $(UNIT_OPT)
SIM_ARGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# $(call tmk_sim,NAME,TOP,SOURCES,VERILATOR_FLAGS,PLUSARGS) builds and runs one testbench
define tmk_sim
	@mkdir -p $(BUILD)/$(1)
	$(VERILATOR_SIM) $(4) --top-module $(2) --Mdir $(BUILD)/$(1) -o V$(2) $(3) > $(BUILD)/$(1).build.log 2>&1 \
	  || { tail -40 $(BUILD)/$(1).build.log; echo "BUILD FAILED $(1)"; exit 1; }
	$(BUILD)/$(1)/V$(2) $(SIM_ARGS) $(5)
endef

# $(eval $(call tmk_unit,NAME,TOP,SOURCES,SEEDS,FLAGS)) adds unit-NAME, which builds the
# testbench TOP once into $(BUILD)/unit/NAME and runs it on each seed, passed as +seed=N.
# FLAGS are added to the common Verilator options.
UNIT_VERILATOR := verilator --binary --timing --assert -j 2 --x-initial unique --x-assign unique -O2 \
  $(UNIT_OPT)

define tmk_unit
UNIT_TESTS += unit-$(1)
.PHONY: unit-$(1)
unit-$(1): $(BUILD)/unit/$(1)/V$(2)
	$(foreach seed,$(4),$(BUILD)/unit/$(1)/V$(2) +verilator+rand+reset+2 +verilator+seed+$(seed) +seed=$(seed) && ) true

$(BUILD)/unit/$(1)/V$(2): $(3) $(lastword $(MAKEFILE_LIST))
	mkdir -p $(BUILD)/unit/$(1)
	$(UNIT_VERILATOR) $(5) --top-module $(2) -Mdir $(BUILD)/unit/$(1) -o V$(2) $(3)
endef

UNIT_TESTS :=
TOP_TESTS :=
MODEL_TESTS :=
FORMAL_TESTS :=
include $(wildcard dv/unit/*/unit.mk)
include dv/model/model.mk
include dv/harness/harness.mk
include $(wildcard formal/*/formal.mk)
include dv/coverage/coverage.mk
include syn/synth.mk
include syn/pnr/pnr.mk
include dv/gls/gls.mk

.PHONY: all ci lint test elab formal format format-check mutants clean

all: lint test elab

# The sign-off run of CI: every target side by side
ci:
	@BUILD=$(BUILD) tools/ci.sh

lint:
	@BUILD=$(BUILD) tools/lint.sh

# The longest targets of each list start first: $(call first,LONGEST,ALL)
first = $(foreach target,$(1),$(filter $(target),$(2))) $(filter-out $(1),$(2))
TEST_FIRST := test-top unit-lbuf unit-sel unit-agg unit-tcache
FORMAL_FIRST := formal-lbuf-census-prove formal-lbuf-prove formal-sgm-above-prove formal-equiv-m040 formal-lbuf-agg-prove \
  formal-equiv-m041 formal-equiv-m010 formal-lbuf-agg-bound formal-equiv-m014

test:
	@mkdir -p $(BUILD)
	@BUILD=$(BUILD) tools/run_tests.sh $(TEST_JOBS) \
	  $(call first,$(TEST_FIRST),$(TOP_TESTS) $(MODEL_TESTS) $(UNIT_TESTS))

elab:
	@mkdir -p $(BUILD)/elab
	@rm -f $(BUILD)/elab/yosys.log $(BUILD)/elab/elab.json
	@start=$$(date +%s); TMPDIR=/tmp ELAB_JSON=$(BUILD)/elab/elab.json \
	  yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl > /dev/null 2>&1; status=$$?; \
	  python3 tools/elab_check.py $(BUILD)/elab/yosys.log $(BUILD)/elab/elab.json; check=$$?; \
	  if [ $$status -ne 0 ]; then tail -20 $(BUILD)/elab/yosys.log; echo "elab: FAIL (yosys exit $$status)"; fi; \
	  echo "elab: done in $$(( $$(date +%s) - start )) s"; \
	  [ $$status -eq 0 ] && [ $$check -eq 0 ]

SV_SOURCES = $(shell find rtl dv syn -name '*.sv' 2>/dev/null)

format:
	verible-verilog-format --inplace $(SV_SOURCES)

format-check:
	@verible-verilog-format --verify --inplace $(SV_SOURCES) && echo "format-check: PASS" \
	  || { echo "format-check: FAIL"; exit 1; }

mutants:
	@BUILD=$(BUILD) tools/mutants_run.sh

formal:
	@BUILD=$(BUILD) tools/run_tests.sh $(FORMAL_JOBS) $(call first,$(FORMAL_FIRST),$(FORMAL_TESTS))

clean:
	rm -rf $(BUILD)
