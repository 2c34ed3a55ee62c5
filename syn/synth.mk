# make synth [UNIT=<module>]: ASAP7 slow-corner synthesis and setup timing of
# the whole design or of one unit, which takes the parameters of its instance
# in tmk_top as syn/pnr/config.mk lists it
UNIT ?= tmk_top
SYNTH_DIR = $(BUILD)/synth/$(UNIT)
SYNTH_FAKERAMS = $(shell sed -n 's/^module \(fakeram7_[0-9x]*\).*/\1/p' syn/asap7/fakeram7_bb.sv)
# The whole design is mapped unit by unit and lane by lane in separate runs,
# SYNTH_JOBS at a time, and the netlists are linked under the top for timing.
# Each part run stays under half a gigabyte, where one run of the whole design
# would hold all 1.45 million cells and map them one module after the other.
SYNTH_SPLIT ?= $(if $(filter tmk_top,$(UNIT)),1,0)
SYNTH_JOBS ?= 4
# Gain buffering before timing. A split run buffers every part netlist on its
# own under openroad (syn/buffer.tcl), SYNTH_JOBS at a time, and times the
# linked buffered parts under plain sta. Buffering the linked design in one
# openroad run did not finish in 25 minutes. A one-unit run buffers and times
# its netlist in one openroad run. Without -pre_placement, repair_design
# inserted no buffers in the unplaced netlist.
SYNTH_STA = $(if $(filter 1,$(SYNTH_SPLIT)),sta,openroad -threads 1)
SYNTH_ENV = TMPDIR=/tmp SYNTH_TOP=$(UNIT) SYNTH_OUT=$(SYNTH_DIR) \
  SYNTH_LIB_DIR=$(FLOW_HOME)/platforms/asap7/lib/NLDM SYNTH_FAKERAMS="$(SYNTH_FAKERAMS)"
SYNTH_TIME = /usr/bin/time -v

.PHONY: synth synth-netlist synth-timing

synth: synth-netlist
	@$(MAKE) --no-print-directory synth-timing UNIT=$(UNIT)

synth-netlist:
	@rm -rf $(SYNTH_DIR)
	@mkdir -p $(SYNTH_DIR)
	@date +%s > $(SYNTH_DIR)/start
ifeq ($(SYNTH_SPLIT),1)
	@$(SYNTH_ENV) SYNTH_MODE=list yosys -q -l $(SYNTH_DIR)/list.log -c syn/synth.tcl > /dev/null 2>&1 \
	  || { tail -20 $(SYNTH_DIR)/list.log; echo "synth: FAIL $(UNIT) (yosys list)"; exit 1; }
	@echo "synth: $(UNIT) in $$(wc -l < $(SYNTH_DIR)/parts.txt) parts, $(SYNTH_JOBS) at a time"
	@seq 1 $$(wc -l < $(SYNTH_DIR)/parts.txt) | xargs -P $(SYNTH_JOBS) -I{} sh -c '\
	  dir=$(SYNTH_DIR)/part/{}; mkdir -p $$dir; \
	  $(SYNTH_ENV) SYNTH_MODE=part SYNTH_OUT=$$dir SYNTH_PART="$$(sed -n {}p $(SYNTH_DIR)/parts.txt)" \
	  $(SYNTH_TIME) -o $$dir/yosys.time yosys -q -l $$dir/yosys.log -c syn/synth.tcl > /dev/null 2>&1 \
	  || { tail -20 $$dir/yosys.log; echo "synth: FAIL part {} (yosys)"; exit 255; }'
	@echo "synth: buffering $$(wc -l < $(SYNTH_DIR)/parts.txt) parts, $(SYNTH_JOBS) at a time"
	@seq 1 $$(wc -l < $(SYNTH_DIR)/parts.txt) | xargs -P $(SYNTH_JOBS) -I{} sh -c '\
	  dir=$(SYNTH_DIR)/part/{}; \
	  $(SYNTH_ENV) SYNTH_OUT=$$dir SYNTH_PARTS=$(SYNTH_DIR)/parts.txt \
	  SYNTH_PART="$$(sed -n {}p $(SYNTH_DIR)/parts.txt)" \
	  $(SYNTH_TIME) -o $$dir/buffer.time openroad -threads 1 -no_splash -exit syn/buffer.tcl \
	  > $$dir/buffer.log 2>&1 && grep -q "^buffer: done" $$dir/buffer.log \
	  || { rm -f $$dir/buffered.v; tail -20 $$dir/buffer.log; echo "synth: FAIL part {} (buffer)"; exit 255; }'
	@for part in $$(seq 1 $$(wc -l < $(SYNTH_DIR)/parts.txt)); do \
	  cat $(SYNTH_DIR)/part/$$part/buffered.v || exit 1; done > $(SYNTH_DIR)/netlist.v
else
	@flow=$$($(if $(filter tmk_top,$(UNIT)),echo tmk_top,$(call pnr_config,$(UNIT),DESIGN_NAME VERILOG_TOP_PARAMS))) \
	  || { echo "synth: FAIL $(UNIT) (no instance listed in syn/pnr/config.mk)"; exit 1; }; \
	  set -- $$flow; [ "$$1" = "$(UNIT)" ] || { echo "synth: FAIL $(UNIT) is not a module"; exit 1; }; \
	  shift; echo "synth: $(UNIT) with the parameters of its instance: $${*:-none}"; \
	  $(SYNTH_ENV) SYNTH_PARAMS="$$*" $(SYNTH_TIME) -o $(SYNTH_DIR)/yosys.time yosys -q \
	  -l $(SYNTH_DIR)/yosys.log -c syn/synth.tcl > /dev/null 2>&1 \
	  || { tail -20 $(SYNTH_DIR)/yosys.log; echo "synth: FAIL $(UNIT) (yosys)"; exit 1; }
endif

# The timing of every endpoint, then the port analysis under plain sta. They
# run one after the other because each holds the whole netlist.
synth-timing:
	@rm -f $(SYNTH_DIR)/timing.rpt $(SYNTH_DIR)/ports.rpt $(SYNTH_DIR)/sta.time $(SYNTH_DIR)/ports.time
	@$(SYNTH_ENV) $(SYNTH_TIME) -o $(SYNTH_DIR)/sta.time $(SYNTH_STA) -no_splash -exit syn/sta.tcl \
	  > $(SYNTH_DIR)/timing.rpt 2>&1 \
	  || { tail -20 $(SYNTH_DIR)/timing.rpt; echo "synth: FAIL $(UNIT) (timing)"; exit 1; }
	@$(SYNTH_ENV) SYNTH_STA_MODE=ports $(SYNTH_TIME) -o $(SYNTH_DIR)/ports.time sta -no_splash -exit \
	  syn/sta.tcl > $(SYNTH_DIR)/ports.rpt 2>&1 \
	  || { tail -20 $(SYNTH_DIR)/ports.rpt; echo "synth: FAIL $(UNIT) (ports)"; exit 1; }
	@echo "synth: wall clock $$(( $$(date +%s) - $$(cat $(SYNTH_DIR)/start) )) s" > $(SYNTH_DIR)/wall.txt
	@python3 tools/synth_report.py $(UNIT) $(SYNTH_DIR)
