# Access order of the upper-path memories of SGM mode, at 2 columns, 3 rows and
# 32 levels: one unbounded proof and one cover task per path, and the Verilator
# run at up to 4 columns and 128 levels, as separate targets so that make formal
# can take them side by side
FORMAL_TESTS += formal-sgm-above-prove formal-sgm-left-prove formal-sgm-right-prove
FORMAL_TESTS += formal-sgm-above-cover formal-sgm-left-cover formal-sgm-right-cover formal-sgm-sim

SGM_PROOF_SIZE := 2 columns, 3 rows, 32 levels
SGM_PATH_above := 2
SGM_PATH_left := 1
SGM_PATH_right := 3

# Path 2 at 48 levels, two words a column: about 14 minutes, outside make formal
SGM_SIZE_above_words := 2 columns, 3 rows, 48 levels

SGM_PROVE := formal-sgm-above-prove formal-sgm-left-prove formal-sgm-right-prove formal-sgm-above-words-prove
SGM_COVER := formal-sgm-above-cover formal-sgm-left-cover formal-sgm-right-cover

.PHONY: formal-sgm $(SGM_PROVE) $(SGM_COVER)
formal-sgm: $(SGM_PROVE) $(SGM_COVER) formal-sgm-sim

# The stem of formal-sgm-above-words-prove is above-words-prove: sby task
# prove_above_words, work directory sgm_above_words_prove
sgm_mode = $(lastword $(subst -, ,$*))
sgm_case = $(subst -,_,$(patsubst %-$(sgm_mode),%,$*))
sgm_work = $(BUILD)/formal/sgm_$(subst -,_,$*)

$(SGM_PROVE) $(SGM_COVER): formal-sgm-%:
	@mkdir -p $(BUILD)/formal
	cd formal/sgm && TMPDIR=/tmp sby -f -d $(abspath $(sgm_work)) sgm.sby $(sgm_mode)_$(sgm_case)
	@python3 tools/sby_result.py $@ $(sgm_mode) $(sgm_work) \
	  "path $(SGM_PATH_$(firstword $(subst _, ,$(sgm_case)))), $(or $(SGM_SIZE_$(sgm_case)),$(SGM_PROOF_SIZE))"

# The harness checks as concurrent SVA in Verilator, with the assertions of
# tmk_sgm_path, for each path
SGM_PROOF_SIM := $(BUILD)/formal/sgm_sim
SGM_SIM_SOURCES := rtl/tmk_pkg.sv formal/sgm/tmk_sgm_path_proof.sv formal/sgm/tb_sgm_path_proof.sv
SGM_SIM_FLAGS := --binary --timing --assert -j 2 --x-initial unique --x-assign unique -Wno-fatal \
	-Wno-lint -Wno-style -y rtl --top-module tb_sgm_path_proof

.PHONY: formal-sgm-sim
formal-sgm-sim:
	@mkdir -p $(SGM_PROOF_SIM)
	@for path in 1 2 3; do \
	  verilator $(SGM_SIM_FLAGS) -GPath=$$path --Mdir $(SGM_PROOF_SIM)/path$$path -o Vtb \
	    $(SGM_SIM_SOURCES) > $(SGM_PROOF_SIM)/path$$path.build.log 2>&1 \
	    || { tail -30 $(SGM_PROOF_SIM)/path$$path.build.log; exit 1; }; \
	  $(SGM_PROOF_SIM)/path$$path/Vtb +verilator+rand+reset+2 +verilator+seed+1 +tb_seed=1 || exit 1; \
	done
