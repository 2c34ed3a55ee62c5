# make layout-carry: the passing layout rows of the README against this tree.
# layout-carry-<unit> runs the flow's own synthesis of the unit twice, on rtl,
# syn and tools at the commit of the row's layout run (its own config.mk) and
# on this tree, and checks that the SDC is unchanged. It passes when the two
# netlists are equal without attributes and comments, or else when
# syn/pnr/carry.tcl proves them equivalent in Yosys. The old tree comes from
# git archive, so these targets need the repository's history and stay out
# of CI.
CARRY_DIR = $(BUILD)/carry

# Unit and commit of each passing layout row
CARRY_ROWS := tmk_regs:1afcc80 tmk_rd:1afcc80 tmk_mesh:591bf05 tmk_remap:591bf05 \
  tmk_tcache_tag:e58f2aa tmk_tcache_data:be8f5de tmk_tcache_miss:be8f5de \
  tmk_cwgt_census:591bf05 tmk_cwgt_vweight:b1975c0 \
  tmk_cwgt_hweight:b1975c0 tmk_vagg_lane:b1975c0 tmk_hagg_lane:591bf05 \
  tmk_hagg_weight_lane:b1975c0 tmk_post_lr:5fb8fbc tmk_post_median:85e7a84 \
  tmk_post_plane:1ad3c99 tmk_post_write:ea7328a tmk_sel_tree:f42c9d0 tmk_sel_norm:591bf05 \
  tmk_sel_ring:591bf05 tmk_sel_finish:1afcc80
CARRY_UNITS := $(foreach row,$(CARRY_ROWS),$(firstword $(subst :, ,$(row))))
carry_commit = $(lastword $(subst :, ,$(filter $(1):%,$(CARRY_ROWS))))

# $(call carry_synth,ROOT,UNIT,DIR): the flow's synthesis of UNIT from the tree at ROOT
define carry_synth
	mkdir -p $(3)
	cd $(3) && TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(1)/syn/pnr/config.mk UNIT=$(2) TMK_ROOT=$(1) NUM_CORES=1 \
	  results/asap7/tmk_$(2)/base/1_2_yosys.v > flow.log 2>&1 \
	  || { tail -20 $(3)/flow.log; echo "layout-carry: FAIL $(2) (flow synthesis in $(3))"; exit 1; }
	sed -e 's/(\*[^*]*\*)//g' -e '/^\/\*.*\*\/$$/d' -e '/^[[:space:]]*$$/d' \
	  $(3)/results/asap7/tmk_$(2)/base/1_2_yosys.v > $(3)/netlist.v
endef

.PHONY: layout-carry $(addprefix layout-carry-,$(CARRY_UNITS))
layout-carry: $(addprefix layout-carry-,$(CARRY_UNITS))

$(addprefix layout-carry-,$(CARRY_UNITS)): layout-carry-%:
	@rm -rf $(CARRY_DIR)/$* && mkdir -p $(CARRY_DIR)/$*/tree
	@date +%s > $(CARRY_DIR)/$*/start
	git archive $(call carry_commit,$*) rtl syn tools | tar -x -C $(CARRY_DIR)/$*/tree
	@cmp -s $(CARRY_DIR)/$*/tree/syn/pnr/constraint.sdc syn/pnr/constraint.sdc \
	  || { echo "layout-carry-$*: FAIL (the SDC differs from the one of the layout run)"; exit 1; }
	$(call carry_synth,$(abspath $(CARRY_DIR))/$*/tree,$(or $(CARRY_THEN_UNIT_$*),$*),$(CARRY_DIR)/$*/then)
	$(call carry_synth,$(CURDIR),$*,$(CARRY_DIR)/$*/now)
	@cd $(CARRY_DIR)/$*; \
	  if cmp -s then/netlist.v now/netlist.v; then \
	    echo "layout-carry-$*: netlists identical ($$(wc -l < now/netlist.v) lines)"; \
	  else \
	    echo "layout-carry-$*: netlists differ in $$(diff then/netlist.v now/netlist.v | grep -c '^[<>]') lines, equivalence run"; \
	    TMPDIR=/tmp CARRY_INSTANCE=$(CARRY_INSTANCE_$*) CARRY_LEVEL=$(or $(CARRY_LEVEL_$*),netlist) \
	      CARRY_ROOT=$(CURDIR) CARRY_FLOW=$(FLOW_HOME) \
	      yosys -l equiv.log -c $(CURDIR)/syn/pnr/carry.tcl > /dev/null 2>&1 \
	      || { tail -20 equiv.log; echo "layout-carry-$*: FAIL (not proved equivalent)"; exit 1; }; \
	    grep -E '^carry:' equiv.log; \
	  fi; \
	  echo "layout-carry-$*: $* at $(call carry_commit,$*) carried to this tree in $$(( $$(date +%s) - $$(cat start) )) s"
