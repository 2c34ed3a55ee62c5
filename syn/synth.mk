# make synth [UNIT=<module>]: ASAP7 slow-corner synthesis and setup timing of
# the whole design or of one unit
UNIT ?= tmk_top
SYNTH_DIR = $(BUILD)/synth/$(UNIT)
SYNTH_FAKERAMS = $(shell sed -n 's/^module \(fakeram7_[0-9x]*\).*/\1/p' syn/asap7/fakeram7_bb.sv)
# OpenSTA inside openroad, which buffers the netlist before timing it. Plain
# sta (SYNTH_STA=sta) times the unbuffered netlist, where a flop driving
# thousands of pins shows tens of nanoseconds.
SYNTH_STA ?= openroad -threads 1
SYNTH_ENV = TMPDIR=/tmp SYNTH_TOP=$(UNIT) SYNTH_OUT=$(SYNTH_DIR) \
  SYNTH_LIB_DIR=$(FLOW_HOME)/platforms/asap7/lib/NLDM SYNTH_FAKERAMS="$(SYNTH_FAKERAMS)"

.PHONY: synth
synth:
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/area.rpt $(SYNTH_DIR)/timing.rpt $(SYNTH_DIR)/netlist.v
	@$(SYNTH_ENV) yosys -q -l $(SYNTH_DIR)/yosys.log -c syn/synth.tcl > /dev/null 2>&1 \
	  || { tail -20 $(SYNTH_DIR)/yosys.log; echo "synth: FAIL $(UNIT) (yosys)"; exit 1; }
	@$(SYNTH_ENV) $(SYNTH_STA) -no_splash -exit syn/sta.tcl > $(SYNTH_DIR)/timing.rpt 2>&1 \
	  || { tail -20 $(SYNTH_DIR)/timing.rpt; echo "synth: FAIL $(UNIT) (timing)"; exit 1; }
	@python3 tools/synth_report.py $(UNIT) $(SYNTH_DIR)/area.rpt $(SYNTH_DIR)/timing.rpt
