# Read tracker at sixteen IDs: unbounded proof, covers and the Verilator run,
# as separate targets so that make formal can take them side by side
FORMAL_TESTS += formal-rd-prove formal-rd-cover

.PHONY: formal-rd formal-rd-prove formal-rd-cover
formal-rd: formal-rd-prove formal-rd-cover formal-rd-sim

formal-rd-prove:
	@mkdir -p $(BUILD)/formal
	cd formal/rd && sby -f -d $(abspath $(BUILD))/formal/rd_prove rd.sby prove
	@python3 tools/sby_result.py $@ prove $(BUILD)/formal/rd_prove "tmk_rd at the default 16 read IDs"

formal-rd-cover:
	@mkdir -p $(BUILD)/formal
	cd formal/rd && sby -f -d $(abspath $(BUILD))/formal/rd_cover rd.sby cover
	@python3 tools/sby_result.py $@ cover $(BUILD)/formal/rd_cover "tmk_rd at the default 16 read IDs"

# The harness checks and the tmk_rd assertions as concurrent SVA in Verilator
FORMAL_TESTS += formal-rd-sim
RD_PROOF_SIM := $(BUILD)/formal/rd_sim

.PHONY: formal-rd-sim
formal-rd-sim:
	@mkdir -p $(RD_PROOF_SIM)
	verilator --binary --timing --assert -j 2 --x-initial unique --x-assign unique -Wno-fatal \
		-Wno-lint -Wno-style --top-module tb_rd_proof --Mdir $(RD_PROOF_SIM) -o Vtb \
		rtl/tmk_pkg.sv rtl/tmk_rd.sv formal/rd/tmk_rd_formal.sv formal/rd/tb_rd_proof.sv \
		> $(RD_PROOF_SIM).build.log 2>&1 || { tail -30 $(RD_PROOF_SIM).build.log; exit 1; }
	$(RD_PROOF_SIM)/Vtb +verilator+rand+reset+2 +verilator+seed+1 +tb_seed=1
