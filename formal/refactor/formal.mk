# Equivalence of each unit whose logic moved into modules of its own with its
# version before the move. The gold design is read from git at REFACTOR_BASE,
# so these targets need the repository's history and stay out of make formal.
# Each <unit>.eqy reads @GOLD@/rtl for the old sources and rtl for the new.
# tmk_tcache takes two runs, one for each cache that tmk_top instantiates.
# tmk_sgm came after REFACTOR_BASE, so it has a base of its own.
REFACTOR_BASE := 6d48f11
REFACTOR_BASE_tmk_sgm := 379369f
REFACTOR_UNITS := tmk_vagg tmk_hagg tmk_sel tmk_top tmk_tcache tmk_regs tmk_sgm
REFACTOR_RUNS_tmk_tcache := tmk_tcache tmk_tcache_right
REFACTOR_DIR = $(BUILD)/formal/refactor

.PHONY: formal-refactor $(addprefix formal-refactor-,$(REFACTOR_UNITS))
formal-refactor: $(addprefix formal-refactor-,$(REFACTOR_UNITS))

$(addprefix formal-refactor-,$(REFACTOR_UNITS)): formal-refactor-%:
	@rm -rf $(REFACTOR_DIR)/$* && mkdir -p $(REFACTOR_DIR)/$*/gold
	git archive $(or $(REFACTOR_BASE_$*),$(REFACTOR_BASE)) rtl | tar -x -C $(REFACTOR_DIR)/$*/gold
	@for run in $(or $(REFACTOR_RUNS_$*),$*); do \
	  echo "eqy $$run"; \
	  sed 's|@GOLD@|$(abspath $(REFACTOR_DIR))/$*/gold|g' formal/refactor/$$run.eqy \
	    > $(REFACTOR_DIR)/$*/$$run.eqy || exit 1; \
	  TMPDIR=/tmp eqy -j 2 -f -d $(REFACTOR_DIR)/$*/run_$$run $(REFACTOR_DIR)/$*/$$run.eqy \
	    > $(REFACTOR_DIR)/$*/$$run.log 2>&1; status=$$?; \
	  grep -E 'Failed to prove|proved designs equivalent|DONE' $(REFACTOR_DIR)/$*/$$run.log; \
	  [ $$status -eq 0 ] && grep -q 'Successfully proved designs equivalent' $(REFACTOR_DIR)/$*/$$run.log \
	    || { tail -20 $(REFACTOR_DIR)/$*/$$run.log; echo "formal-refactor-$*: FAIL in $$run"; exit 1; }; \
	done
	@echo "formal-refactor-$*: $* proved equivalent to its version at $(or $(REFACTOR_BASE_$*),$(REFACTOR_BASE))"
