# Equivalence of the surviving mutant table rows. Each row's fault is applied
# to a copy of its file, and eqy proves the copy (gate) equal to the original
# RTL (gold) from mXXX.eqy. m041 takes two runs, one for each lane parameter
# set of the shipping tmk_hagg.
#
# m014 stays a SymbiYosys miter (m014.sby, tmk_post_lr_equiv.sv). x_q differs
# between the copies until the first frame start, which is safe only because
# the delay FIFO is empty until then. In eqy that invariant needs the FIFO
# control in one partition with x_q, where k-induction cannot prove it (the
# FIFO may stall for any number of cycles) and abc pdr did not finish in ten
# minutes at a depth of 16, while the miter states the invariant itself.
EQUIV_ROWS := m010 m014 m022 m024 m027 m040 m041 m050 m069
EQUIV_MITER_ROWS := m014
EQUIV_RUNS_m041 := m041 m041_weight
FORMAL_TESTS += $(addprefix formal-equiv-,$(EQUIV_ROWS))

# The .eqy and .sby files read the mutant from build/formal/equiv, so each run
# takes a copy of its file with that path moved under $(BUILD)
EQUIV_DIR = $(BUILD)/formal/equiv
EQUIV_PATHS = sed 's|\(\.\./\.\./\)\?build/formal/|$(abspath $(BUILD))/formal/|'

.PHONY: formal-equiv $(addprefix formal-equiv-,$(EQUIV_ROWS))
formal-equiv: $(addprefix formal-equiv-,$(EQUIV_ROWS))

$(addprefix formal-equiv-,$(filter-out $(EQUIV_MITER_ROWS),$(EQUIV_ROWS))): formal-equiv-%:
	@mkdir -p $(EQUIV_DIR)
	python3 formal/equiv/mutate.py $* $(EQUIV_DIR)/$*
	@for run in $(or $(EQUIV_RUNS_$*),$*); do \
	  echo "eqy $$run"; \
	  $(EQUIV_PATHS) formal/equiv/$$run.eqy > $(EQUIV_DIR)/$$run.eqy || exit 1; \
	  TMPDIR=/tmp eqy -j 2 -f -d $(BUILD)/formal/equiv_$$run $(EQUIV_DIR)/$$run.eqy \
	    > $(BUILD)/formal/equiv_$$run.log 2>&1; status=$$?; \
	  grep -E 'Failed to prove|proved designs equivalent|DONE' $(BUILD)/formal/equiv_$$run.log; \
	  [ $$status -eq 0 ] || exit 1; \
	done
	@echo "formal-equiv-$*: mutant proved equivalent to the original by eqy"

$(addprefix formal-equiv-,$(EQUIV_MITER_ROWS)): formal-equiv-%:
	@mkdir -p $(EQUIV_DIR)
	python3 formal/equiv/mutate.py $* $(EQUIV_DIR)/$* --rename
	$(EQUIV_PATHS) formal/equiv/$*.sby > $(EQUIV_DIR)/$*.sby
	cd formal/equiv && TMPDIR=/tmp sby -f -d $(abspath $(BUILD))/formal/equiv_$* $(abspath $(EQUIV_DIR))/$*.sby
	@echo "formal-equiv-$*: mutant proved equivalent to the original by induction in a miter"
