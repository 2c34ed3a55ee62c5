# Access order of the upper-path memories of SGM mode, at 2 columns, 3 rows and
# 32 levels: one unbounded proof and one cover task per path, and the Verilator
# run at up to 4 columns and 128 levels, as separate targets so that make formal
# can take them side by side
FORMAL_TESTS += formal-sgm-above-prove formal-sgm-left-prove formal-sgm-right-prove
FORMAL_TESTS += formal-sgm-above-cover formal-sgm-left-cover formal-sgm-right-cover formal-sgm-sim

SGM_PROOF_SIZE := 2 columns, 3 rows, 32 levels

.PHONY: formal-sgm formal-sgm-above-prove formal-sgm-left-prove formal-sgm-right-prove
.PHONY: formal-sgm-above-cover formal-sgm-left-cover formal-sgm-right-cover
formal-sgm: formal-sgm-above-prove formal-sgm-left-prove formal-sgm-right-prove formal-sgm-above-words-prove \
	formal-sgm-above-cover formal-sgm-left-cover formal-sgm-right-cover formal-sgm-sim

formal-sgm-above-prove:
	@mkdir -p $(BUILD)/formal
	cd formal/sgm && TMPDIR=/tmp sby -f -d $(abspath $(BUILD))/formal/sgm_above_prove sgm.sby prove_above
	@python3 tools/sby_result.py $@ prove $(BUILD)/formal/sgm_above_prove "path 2, $(SGM_PROOF_SIZE)"

formal-sgm-left-prove:
	@mkdir -p $(BUILD)/formal
	cd formal/sgm && TMPDIR=/tmp sby -f -d $(abspath $(BUILD))/formal/sgm_left_prove sgm.sby prove_left
	@python3 tools/sby_result.py $@ prove $(BUILD)/formal/sgm_left_prove "path 1, $(SGM_PROOF_SIZE)"

formal-sgm-right-prove:
	@mkdir -p $(BUILD)/formal
	cd formal/sgm && TMPDIR=/tmp sby -f -d $(abspath $(BUILD))/formal/sgm_right_prove sgm.sby prove_right
	@python3 tools/sby_result.py $@ prove $(BUILD)/formal/sgm_right_prove "path 3, $(SGM_PROOF_SIZE)"

# Path 2 at 48 levels, two words a column: about 14 minutes, outside make formal
.PHONY: formal-sgm-above-words-prove
formal-sgm-above-words-prove:
	@mkdir -p $(BUILD)/formal
	cd formal/sgm && TMPDIR=/tmp sby -f -d $(abspath $(BUILD))/formal/sgm_above_words_prove sgm.sby prove_above_words
	@python3 tools/sby_result.py $@ prove $(BUILD)/formal/sgm_above_words_prove "path 2, 2 columns, 3 rows, 48 levels"

formal-sgm-above-cover:
	@mkdir -p $(BUILD)/formal
	cd formal/sgm && TMPDIR=/tmp sby -f -d $(abspath $(BUILD))/formal/sgm_above_cover sgm.sby cover_above
	@python3 tools/sby_result.py $@ cover $(BUILD)/formal/sgm_above_cover "path 2, $(SGM_PROOF_SIZE)"

formal-sgm-left-cover:
	@mkdir -p $(BUILD)/formal
	cd formal/sgm && TMPDIR=/tmp sby -f -d $(abspath $(BUILD))/formal/sgm_left_cover sgm.sby cover_left
	@python3 tools/sby_result.py $@ cover $(BUILD)/formal/sgm_left_cover "path 1, $(SGM_PROOF_SIZE)"

formal-sgm-right-cover:
	@mkdir -p $(BUILD)/formal
	cd formal/sgm && TMPDIR=/tmp sby -f -d $(abspath $(BUILD))/formal/sgm_right_cover sgm.sby cover_right
	@python3 tools/sby_result.py $@ cover $(BUILD)/formal/sgm_right_cover "path 3, $(SGM_PROOF_SIZE)"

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
