# make pnr PNR_UNIT=<module>: layout of one unit with the shared config and SDC
PNR_UNIT ?= tmk_regs
PNR_DIR = $(BUILD)/pnr/$(PNR_UNIT)

.PHONY: pnr
pnr:
	@mkdir -p $(PNR_DIR)
	@date +%s > $(PNR_DIR)/start
	cd $(PNR_DIR) && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk UNIT=$(PNR_UNIT) TMK_ROOT=$(CURDIR) \
	  NUM_CORES=$(BUILD_JOBS) > flow.log 2>&1 || { tail -30 flow.log; echo "pnr: FAIL $(PNR_UNIT) (flow)"; exit 1; }
	@echo "pnr: flow of $(PNR_UNIT) took $$(( $$(date +%s) - $$(cat $(PNR_DIR)/start) )) s"
	python3 tools/pnr_check.py $(PNR_DIR)

include syn/pnr/carry.mk
