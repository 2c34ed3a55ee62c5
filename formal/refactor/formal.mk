# Equivalence of each unit whose logic moved into modules of its own with its
# version before the move. The gold design is read from git at REFACTOR_BASE,
# so these targets need the repository's history and stay out of make formal.
# Each <unit>.eqy reads @GOLD@/rtl for the old sources and @GATE@/rtl for the
# new. tmk_tcache takes two runs, one for each cache that tmk_top instantiates.
# tmk_sgm came after REFACTOR_BASE, so it has a base of its own.
REFACTOR_BASE := 6d48f11
REFACTOR_BASE_tmk_sgm := 379369f
REFACTOR_UNITS := tmk_vagg tmk_hagg tmk_sel tmk_top tmk_tcache tmk_regs tmk_sgm
REFACTOR_RUNS_tmk_tcache := tmk_tcache tmk_tcache_right
REFACTOR_DIR = $(BUILD)/formal/refactor

# Release 1.0. SGM mode added logic to tmk_vagg, tmk_hagg, tmk_regs and tmk_top
# after it, and three fields to tmk_frame_cfg_t, which eqy cannot pair with the
# narrower cfg_i of the gold tmk_sel and tmk_tcache. So the split of these units
# is proved on the release tree, read from git too, and tmk_sgm on this tree.
RELEASE_1_0 := 7ac69c5
REFACTOR_HEAD_tmk_vagg := $(RELEASE_1_0)
REFACTOR_HEAD_tmk_hagg := $(RELEASE_1_0)
REFACTOR_HEAD_tmk_regs := $(RELEASE_1_0)
REFACTOR_HEAD_tmk_top := $(RELEASE_1_0)
REFACTOR_HEAD_tmk_sel := $(RELEASE_1_0)
REFACTOR_HEAD_tmk_tcache := $(RELEASE_1_0)

# The search offset then widened tmk_frame_cfg_t too, and tmk_sgm_left and
# tmk_sgm_path, the black boxes of tmk_sgm.eqy, take the whole frame
# configuration. So tmk_sgm is proved on the last tree before that, whose
# tmk_sgm, tmk_sgm_in and tmk_sgm_out are those of this tree.
REFACTOR_HEAD_tmk_sgm := 35a2389

# Units of the working tree with the SGM fields and the search offset at 0 (ASW
# mode, no offset) against release 1.0. Each <unit>_asw.eqy reads the unit
# through formal/refactor/<unit>_asw.sv, which takes the frame configuration of
# 1.0 and holds the fields added after it at 0.
ASW_UNITS := tmk_vagg tmk_hagg tmk_sel tmk_tcache
ASW_RUNS_tmk_vagg := tmk_vagg_asw tmk_vagg_lane_asw
ASW_RUNS_tmk_tcache := tmk_tcache_asw tmk_tcache_right_asw

# $(call refactor_eqy,TARGET,DIR,GATE,RUNS) writes each RUNS.eqy into DIR with
# the gold tree in DIR/gold and the gate tree in GATE, runs eqy on it, and
# fails unless every run proves its designs equivalent
define refactor_eqy
	@for run in $(4); do \
	  echo "eqy $$run"; \
	  sed -e 's|@GOLD@|$(abspath $(2))/gold|g' -e 's|@GATE@|$(abspath $(3))|g' formal/refactor/$$run.eqy \
	    > $(2)/$$run.eqy || exit 1; \
	  TMPDIR=/tmp eqy -j 2 -f -d $(2)/run_$$run $(2)/$$run.eqy > $(2)/$$run.log 2>&1; status=$$?; \
	  grep -E 'Failed to prove|proved designs equivalent|DONE' $(2)/$$run.log; \
	  [ $$status -eq 0 ] && grep -q 'Successfully proved designs equivalent' $(2)/$$run.log \
	    || { tail -20 $(2)/$$run.log; echo "$(1): FAIL in $$run"; exit 1; }; \
	done
endef

# The working tree, named by its commit and whether rtl or formal/refactor differ from it
refactor_tree = this tree (HEAD $$(git rev-parse --short HEAD)$$(test -z "$$(git status --porcelain -- rtl formal/refactor)" \
  || echo ', with uncommitted changes'))

.PHONY: formal-refactor $(addprefix formal-refactor-,$(REFACTOR_UNITS))
formal-refactor: $(addprefix formal-refactor-,$(REFACTOR_UNITS))

$(addprefix formal-refactor-,$(REFACTOR_UNITS)): formal-refactor-%:
	@rm -rf $(REFACTOR_DIR)/$* && mkdir -p $(REFACTOR_DIR)/$*/gold
	git archive $(or $(REFACTOR_BASE_$*),$(REFACTOR_BASE)) rtl | tar -x -C $(REFACTOR_DIR)/$*/gold
	$(if $(REFACTOR_HEAD_$*),@mkdir -p $(REFACTOR_DIR)/$*/gate)
	$(if $(REFACTOR_HEAD_$*),git archive $(REFACTOR_HEAD_$*) rtl | tar -x -C $(REFACTOR_DIR)/$*/gate)
	$(call refactor_eqy,$@,$(REFACTOR_DIR)/$*,$(if $(REFACTOR_HEAD_$*),$(REFACTOR_DIR)/$*/gate,.),$(or $(REFACTOR_RUNS_$*),$*))
	@echo "formal-refactor-$*: $* $(if $(REFACTOR_HEAD_$*),at $(REFACTOR_HEAD_$*),of $(refactor_tree)) proved equivalent to its version at $(or $(REFACTOR_BASE_$*),$(REFACTOR_BASE))"

.PHONY: formal-asw $(addprefix formal-asw-,$(ASW_UNITS))
formal-asw: $(addprefix formal-asw-,$(ASW_UNITS))

$(addprefix formal-asw-,$(ASW_UNITS)): formal-asw-%:
	@rm -rf $(REFACTOR_DIR)/asw_$* && mkdir -p $(REFACTOR_DIR)/asw_$*/gold
	git archive $(RELEASE_1_0) rtl | tar -x -C $(REFACTOR_DIR)/asw_$*/gold
	$(call refactor_eqy,$@,$(REFACTOR_DIR)/asw_$*,.,$(or $(ASW_RUNS_$*),$*_asw))
	@echo "formal-asw-$*: $* of $(refactor_tree) with the SGM fields and the search offset at 0 proved equivalent to its version at $(RELEASE_1_0)"
