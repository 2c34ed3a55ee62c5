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

# Aggregation ring: the frame bound at its own 32 banks and reach 15 on 2x33
# pixels, and every other property, with the covers, at the same shape on
# 8 banks and reach 3 on 2x9 pixels, with any pixel period from 2 to 8
FORMAL_TESTS += formal-lbuf-agg-prove formal-lbuf-agg-cover formal-lbuf-agg-bound

.PHONY: formal-lbuf-agg formal-lbuf-agg-prove formal-lbuf-agg-cover formal-lbuf-agg-bound
formal-lbuf-agg: formal-lbuf-agg-prove formal-lbuf-agg-cover formal-lbuf-agg-bound formal-lbuf-agg-sim

formal-lbuf-agg-prove:
	@mkdir -p $(BUILD)/formal
	cd formal/lbuf && TMPDIR=/tmp sby -f -d $(abspath $(BUILD))/formal/lbuf_agg_prove lbuf.sby agg_prove
	@python3 tools/sby_result.py $@ prove $(BUILD)/formal/lbuf_agg_prove "2x9 pixels on 8 banks, window reach 3, row pad 0, frame pad 3, pixel period 2 to 8, all properties but the frame bound"

formal-lbuf-agg-cover:
	@mkdir -p $(BUILD)/formal
	cd formal/lbuf && TMPDIR=/tmp sby -f -d $(abspath $(BUILD))/formal/lbuf_agg_cover lbuf.sby agg_cover
	@python3 tools/sby_result.py $@ cover $(BUILD)/formal/lbuf_agg_cover "2x9 pixels on 8 banks, window reach 3, row pad 0, frame pad 3, words and steps at full rate"

formal-lbuf-agg-bound:
	@mkdir -p $(BUILD)/formal
	cd formal/lbuf && TMPDIR=/tmp sby -f -d $(abspath $(BUILD))/formal/lbuf_agg_bound lbuf.sby agg_bound
	@python3 tools/sby_result.py $@ prove $(BUILD)/formal/lbuf_agg_bound "2x33 pixels on 32 banks, window reach 15, row pad 0, frame pad 15, frame bound at pixel period 2 only"

# The same harness at the aggregation ring's own size in Verilator
FORMAL_TESTS += formal-lbuf-agg-sim
LBUF_AGG_SIM := $(BUILD)/formal/lbuf_agg_sim
LBUF_AGG_PARAMS := -GBanks=32 -GReach=15 -GRowPad=0 -GFramePad=15 -GHeight=33 -GWidth=2 -GMaxPeriod=8 \
	-GFrameCycles=180 -GWatch=1 -GStartOdds=1000 -GCycles=1000000

.PHONY: formal-lbuf-agg-sim
formal-lbuf-agg-sim:
	@mkdir -p $(LBUF_AGG_SIM)
	verilator $(LBUF_SIM_FLAGS) $(LBUF_AGG_PARAMS) --Mdir $(LBUF_AGG_SIM) -o Vtb \
		$(LBUF_SIM_SOURCES) > $(LBUF_AGG_SIM).build.log 2>&1 \
		|| { tail -30 $(LBUF_AGG_SIM).build.log; exit 1; }
	$(LBUF_AGG_SIM)/Vtb +verilator+rand+reset+2 +verilator+seed+1 +tb_seed=1
