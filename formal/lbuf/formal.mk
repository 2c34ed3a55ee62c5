# Line-buffer ring at 3x5 pixels on 4 banks: unbounded proof and covers, run
# as two targets so that make formal can take them side by side
FORMAL_TESTS += formal-lbuf-prove formal-lbuf-cover

.PHONY: formal-lbuf formal-lbuf-prove formal-lbuf-cover
formal-lbuf: formal-lbuf-prove formal-lbuf-cover

formal-lbuf-prove:
	@mkdir -p build/formal
	cd formal/lbuf && TMPDIR=/tmp sby -f -d $(CURDIR)/build/formal/lbuf_prove lbuf.sby prove
	@echo "formal-lbuf-prove: unbounded proof (abc pdr) passed at 3x5 pixels on 4 banks"

formal-lbuf-cover:
	@mkdir -p build/formal
	cd formal/lbuf && TMPDIR=/tmp sby -f -d $(CURDIR)/build/formal/lbuf_cover lbuf.sby cover
	@echo "formal-lbuf-cover: every cover reached between steps 86 and 96 at full rate"

# The harness checks and the ring assertions as concurrent SVA in Verilator
FORMAL_TESTS += formal-lbuf-sim
LBUF_PROOF_SIM := build/formal/lbuf_sim

.PHONY: formal-lbuf-sim
formal-lbuf-sim:
	@mkdir -p $(LBUF_PROOF_SIM)
	verilator --binary --timing --assert -j 2 --x-initial unique --x-assign unique -Wno-fatal \
		-Wno-lint -Wno-style -y rtl --top-module tb_lbuf_ring_proof --Mdir $(LBUF_PROOF_SIM) \
		-o Vtb rtl/tmk_pkg.sv formal/lbuf/tmk_lbuf_ring_proof.sv formal/lbuf/tb_lbuf_ring_proof.sv \
		> $(LBUF_PROOF_SIM).build.log 2>&1 || { tail -30 $(LBUF_PROOF_SIM).build.log; exit 1; }
	$(LBUF_PROOF_SIM)/Vtb +verilator+rand+reset+2 +verilator+seed+1 +tb_seed=1
