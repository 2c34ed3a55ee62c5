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

# make pnr-params: each unit of the flow configuration, elaborated alone with
# the parameters that the flow gives it, has every parameter of the instance
# of tmk_top that it stands for
PNR_PARAM_UNITS = $(shell sed -n 's/^PNR_INSTANCE_\([a-z0-9_]*\) =.*/\1/p' syn/pnr/config.mk)

# $(call pnr_config,UNIT,VARIABLES): what the flow configuration gives UNIT
pnr_config = $(MAKE) -s --no-print-directory -f syn/pnr/config.mk TMK_ROOT=$(CURDIR) UNIT=$(1) \
  --eval 'print: ; @echo "$(foreach name,$(2),$$($(name)))"' print

.PHONY: pnr-params
pnr-params:
	@failed=0; \
	for unit in $(PNR_PARAM_UNITS); do \
	  flow=$$($(call pnr_config,$$unit,DESIGN_NAME PNR_INSTANCE_$$(UNIT) VERILOG_TOP_PARAMS)) || { echo "FAIL pnr-params $$unit (flow configuration)"; failed=1; continue; }; \
	  python3 tools/pnr_params.py --check $(CURDIR) $$flow || failed=1; \
	done; \
	[ $$failed -eq 0 ] && echo "pnr-params: PASS $(words $(PNR_PARAM_UNITS)) units" \
	  || { echo "pnr-params: FAIL"; exit 1; }
