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

EQUIV_SIZE_m014 := tmk_post_lr and its mutant at the shipping history and delay depth of 256

$(addprefix formal-equiv-,$(EQUIV_MITER_ROWS)): formal-equiv-%:
	@mkdir -p $(EQUIV_DIR)
	python3 formal/equiv/mutate.py $* $(EQUIV_DIR)/$* --rename
	$(EQUIV_PATHS) formal/equiv/$*.sby > $(EQUIV_DIR)/$*.sby
	cd formal/equiv && TMPDIR=/tmp sby -f -d $(abspath $(BUILD))/formal/equiv_$* \
	  $(abspath $(EQUIV_DIR))/$*.sby > $(abspath $(BUILD))/formal/equiv_$*.log 2>&1 \
	  || { tail -20 $(BUILD)/formal/equiv_$*.log; exit 1; }
	@python3 tools/sby_result.py $@ prove $(BUILD)/formal/equiv_$* "$(EQUIV_SIZE_$*)"

# The frame-end fault of the test plan, which ends the frame once either plane
# is done instead of both. It is no row of the mutant table, because that
# table holds only the rows that the script drew, so it has its own target and
# stays out of formal-equiv. A miter, because the proof rests on invariants of
# the two packers that the miter states (see tmk_post_write_equiv.sv).
FORMAL_TESTS += formal-equiv-frame-end
FRAME_END_OLD := end else if (active_q && (&plane_done_i) && nothing_owed) begin
FRAME_END_NEW := end else if (active_q && (|plane_done_i) && nothing_owed) begin

.PHONY: formal-equiv-frame-end
formal-equiv-frame-end:
	@mkdir -p $(EQUIV_DIR)
	python3 formal/equiv/mutate.py frame_end $(EQUIV_DIR)/frame_end --rename \
	  --file rtl/tmk_post_write.sv --line 231 --old '$(FRAME_END_OLD)' --new '$(FRAME_END_NEW)'
	$(EQUIV_PATHS) formal/equiv/frame_end.sby > $(EQUIV_DIR)/frame_end.sby
	cd formal/equiv && TMPDIR=/tmp sby -f -d $(abspath $(BUILD))/formal/equiv_frame_end \
	  $(abspath $(EQUIV_DIR))/frame_end.sby > $(abspath $(BUILD))/formal/equiv_frame_end.log 2>&1 \
	  || { tail -20 $(BUILD)/formal/equiv_frame_end.log; exit 1; }
	@python3 tools/sby_result.py $@ prove $(BUILD)/formal/equiv_frame_end \
	  "tmk_post_write and its frame-end fault with the two packers of tmk_post"
