# Line-buffer ring at 3x5 pixels on 4 banks and at the census ring's 8 banks
# and reach 3 on 2x9 pixels: unbounded proofs and covers, each its own target
# so that make formal can take them side by side
FORMAL_TESTS += formal-lbuf-prove formal-lbuf-cover
FORMAL_TESTS += formal-lbuf-census-prove formal-lbuf-census-cover

.PHONY: formal-lbuf formal-lbuf-prove formal-lbuf-cover
formal-lbuf: formal-lbuf-prove formal-lbuf-cover

formal-lbuf-prove:
	@mkdir -p $(BUILD)/formal
	cd formal/lbuf && TMPDIR=/tmp sby -f -d $(abspath $(BUILD))/formal/lbuf_prove lbuf.sby prove
	@python3 tools/sby_result.py $@ prove $(BUILD)/formal/lbuf_prove "3x5 pixels on 4 banks, window reach 1"

formal-lbuf-cover:
	@mkdir -p $(BUILD)/formal
	cd formal/lbuf && TMPDIR=/tmp sby -f -d $(abspath $(BUILD))/formal/lbuf_cover lbuf.sby cover
	@python3 tools/sby_result.py $@ cover $(BUILD)/formal/lbuf_cover "3x5 pixels on 4 banks, window reach 1, words and steps at full rate"

.PHONY: formal-lbuf-census formal-lbuf-census-prove formal-lbuf-census-cover
formal-lbuf-census: formal-lbuf-census-prove formal-lbuf-census-cover

formal-lbuf-census-prove:
	@mkdir -p $(BUILD)/formal
	cd formal/lbuf && TMPDIR=/tmp sby -f -d $(abspath $(BUILD))/formal/lbuf_census_prove lbuf.sby census_prove
	@python3 tools/sby_result.py $@ prove $(BUILD)/formal/lbuf_census_prove "2x9 pixels on 8 banks, window reach 3"

formal-lbuf-census-cover:
	@mkdir -p $(BUILD)/formal
	cd formal/lbuf && TMPDIR=/tmp sby -f -d $(abspath $(BUILD))/formal/lbuf_census_cover lbuf.sby census_cover
	@python3 tools/sby_result.py $@ cover $(BUILD)/formal/lbuf_census_cover "2x9 pixels on 8 banks, window reach 3, words and steps at full rate"

# The harness checks and the ring assertions as concurrent SVA in Verilator,
# at both sizes
FORMAL_TESTS += formal-lbuf-sim formal-lbuf-census-sim
LBUF_PROOF_SIM := $(BUILD)/formal/lbuf_sim
LBUF_CENSUS_SIM := $(BUILD)/formal/lbuf_census_sim
LBUF_SIM_SOURCES := rtl/tmk_pkg.sv formal/lbuf/tmk_lbuf_ring_proof.sv formal/lbuf/tb_lbuf_ring_proof.sv
LBUF_SIM_FLAGS := --binary --timing --assert -j 2 --x-initial unique --x-assign unique -Wno-fatal \
	-Wno-lint -Wno-style -y rtl --top-module tb_lbuf_ring_proof
# The census size of the census tasks in lbuf.sby
LBUF_CENSUS_PARAMS := -GBanks=8 -GReach=3 -GRowPad=3 -GFramePad=0 -GHeight=9 -GWidth=2 -GFrameCycles=72

.PHONY: formal-lbuf-sim formal-lbuf-census-sim
formal-lbuf-sim:
	@mkdir -p $(LBUF_PROOF_SIM)
	verilator $(LBUF_SIM_FLAGS) --Mdir $(LBUF_PROOF_SIM) -o Vtb $(LBUF_SIM_SOURCES) \
		> $(LBUF_PROOF_SIM).build.log 2>&1 || { tail -30 $(LBUF_PROOF_SIM).build.log; exit 1; }
	$(LBUF_PROOF_SIM)/Vtb +verilator+rand+reset+2 +verilator+seed+1 +tb_seed=1

formal-lbuf-census-sim:
	@mkdir -p $(LBUF_CENSUS_SIM)
	verilator $(LBUF_SIM_FLAGS) $(LBUF_CENSUS_PARAMS) --Mdir $(LBUF_CENSUS_SIM) -o Vtb \
		$(LBUF_SIM_SOURCES) > $(LBUF_CENSUS_SIM).build.log 2>&1 \
		|| { tail -30 $(LBUF_CENSUS_SIM).build.log; exit 1; }
	$(LBUF_CENSUS_SIM)/Vtb +verilator+rand+reset+2 +verilator+seed+1 +tb_seed=1
