# Line-buffer ring at 3x5 pixels on 4 banks, any sequence of frame starts,
# aborts and resets: unbounded proof (abc pdr) and reachability covers
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 96
cover: skip 86

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS -DFORMAL tmk_pkg.sv tmk_ram_sp.sv tmk_fifo.sv tmk_lbuf_ring.sv tmk_lbuf_ring_proof.sv --top tmk_lbuf_ring_proof
cover: read_slang -DSYNTHESIS -DFORMAL -DCOVER_RUN tmk_pkg.sv tmk_ram_sp.sv tmk_fifo.sv tmk_lbuf_ring.sv tmk_lbuf_ring_proof.sv --top tmk_lbuf_ring_proof
prep -top tmk_lbuf_ring_proof
memory_map
opt -fast

[files]
../../rtl/tmk_pkg.sv
../../rtl/tmk_ram_sp.sv
../../rtl/tmk_fifo.sv
../../rtl/tmk_lbuf_ring.sv
tmk_lbuf_ring_proof.sv
