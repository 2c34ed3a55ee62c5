# Line-buffer ring at 3x5 pixels on 4 banks, any sequence of frame starts,
# aborts and resets: unbounded proof (abc pdr) and reachability covers
[tasks]
prove
cover

# The covers run at full rate and are checked only from step 86, because two
# frames end at step 87 at the earliest and proving the earlier steps empty
# would take most of the run
[options]
prove: mode prove
cover: mode cover
cover: depth 96
cover: skip 86
# The proof takes about 20 minutes of one core, and CI runs it beside the
# other targets, so the limit leaves room for a shared machine
timeout 3600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS -DFORMAL -y rtl rtl/tmk_pkg.sv tmk_lbuf_ring_proof.sv --top tmk_lbuf_ring_proof
cover: read_slang -DSYNTHESIS -DFORMAL -DCOVER_RUN -y rtl rtl/tmk_pkg.sv tmk_lbuf_ring_proof.sv --top tmk_lbuf_ring_proof
prep -top tmk_lbuf_ring_proof
memory_map
opt -fast

[files]
rtl ../../rtl
tmk_lbuf_ring_proof.sv
