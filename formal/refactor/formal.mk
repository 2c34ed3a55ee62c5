# Equivalence of each unit whose logic moved into modules of its own with its
# version before the move. The gold design is read from git at REFACTOR_BASE,
# so these targets need the repository's history and stay out of make formal.
# Each <unit>.eqy reads @GOLD@/rtl for the old sources and rtl for the new.
REFACTOR_BASE := 6d48f11
REFACTOR_UNITS := tmk_vagg tmk_hagg tmk_sel tmk_top tmk_regs
REFACTOR_DIR = $(BUILD)/formal/refactor

.PHONY: formal-refactor $(addprefix formal-refactor-,$(REFACTOR_UNITS))
formal-refactor: $(addprefix formal-refactor-,$(REFACTOR_UNITS))

$(addprefix formal-refactor-,$(REFACTOR_UNITS)): formal-refactor-%:
	@rm -rf $(REFACTOR_DIR)/$* && mkdir -p $(REFACTOR_DIR)/$*/gold
	git archive $(REFACTOR_BASE) rtl | tar -x -C $(REFACTOR_DIR)/$*/gold
	sed 's|@GOLD@|$(abspath $(REFACTOR_DIR))/$*/gold|g' formal/refactor/$*.eqy > $(REFACTOR_DIR)/$*/$*.eqy
	TMPDIR=/tmp eqy -j 2 -f -d $(REFACTOR_DIR)/$*/run $(REFACTOR_DIR)/$*/$*.eqy \
	  > $(REFACTOR_DIR)/$*/eqy.log 2>&1; status=$$?; \
	  grep -E 'Failed to prove|proved designs equivalent|DONE' $(REFACTOR_DIR)/$*/eqy.log; \
	  [ $$status -eq 0 ] && grep -q 'Successfully proved designs equivalent' $(REFACTOR_DIR)/$*/eqy.log \
	  || { tail -20 $(REFACTOR_DIR)/$*/eqy.log; echo "formal-refactor-$*: FAIL"; exit 1; }
	@echo "formal-refactor-$*: $* proved equivalent to its version at $(REFACTOR_BASE)"
