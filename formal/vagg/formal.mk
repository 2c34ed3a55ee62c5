# Right-column delay of the vertical pass at 8 entries of 4 bits: an unbounded
# proof and a cover task, and the Verilator run of the same checks at that size
# and at the shipping 256 entries of 744 bits, each its own target
FORMAL_TESTS += formal-vagg-prove formal-vagg-cover formal-vagg-sim

VAGG_PROOF_SIZE := 8 entries of 4 bits, every offset from 0 to 7

.PHONY: formal-vagg formal-vagg-prove formal-vagg-cover formal-vagg-sim
formal-vagg: formal-vagg-prove formal-vagg-cover formal-vagg-sim

formal-vagg-prove formal-vagg-cover: formal-vagg-%:
	@mkdir -p $(BUILD)/formal
	cd formal/vagg && TMPDIR=/tmp sby -f -d $(abspath $(BUILD))/formal/vagg_$* vagg.sby $*
	@python3 tools/sby_result.py $@ $* $(BUILD)/formal/vagg_$* "$(VAGG_PROOF_SIZE)"

VAGG_PROOF_SIM := $(BUILD)/formal/vagg_sim
VAGG_SIM_SOURCES := rtl/tmk_pkg.sv rtl/tmk_ram_sp.sv rtl/tmk_vagg_delay.sv \
	formal/vagg/tmk_vagg_delay_proof.sv formal/vagg/tb_vagg_delay_proof.sv
VAGG_SIM_FLAGS := --binary --timing --assert -j 2 --x-initial unique --x-assign unique -Wno-fatal \
	-Wno-lint -Wno-style --top-module tb_vagg_delay_proof

formal-vagg-sim:
	@mkdir -p $(VAGG_PROOF_SIM)
	@for size in "-GDepth=8 -GBits=4" "-GDepth=256 -GBits=744 -GCycles=50000"; do \
	  name=$$(echo $$size | tr -dc '0-9'); \
	  verilator $(VAGG_SIM_FLAGS) $$size --Mdir $(VAGG_PROOF_SIM)/$$name -o Vtb \
	    $(VAGG_SIM_SOURCES) > $(VAGG_PROOF_SIM)/$$name.build.log 2>&1 \
	    || { tail -30 $(VAGG_PROOF_SIM)/$$name.build.log; exit 1; }; \
	  $(VAGG_PROOF_SIM)/$$name/Vtb +verilator+rand+reset+2 +verilator+seed+1 +tb_seed=1 || exit 1; \
	done
