# Line-buffer ring at 3x5 pixels on 4 banks: bounded checks from reset
# bmc: random input gaps and output stalls, depth 40 cycles
# full: words always offered and steps always taken, depth 47 cycles, frame done by cycle 43
[tasks]
bmc
full

[options]
bmc: mode bmc
bmc: depth 40
full: mode bmc
full: depth 47

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang -DSYNTHESIS -DFORMAL tmk_pkg.sv tmk_ram_sp.sv tmk_fifo.sv tmk_lbuf_ring.sv tmk_lbuf_ring_proof.sv --top tmk_lbuf_ring_proof
full: read_slang -DSYNTHESIS -DFORMAL -DFULL_RATE tmk_pkg.sv tmk_ram_sp.sv tmk_fifo.sv tmk_lbuf_ring.sv tmk_lbuf_ring_proof.sv --top tmk_lbuf_ring_proof
prep -top tmk_lbuf_ring_proof
memory_map
opt -fast

[files]
../../rtl/tmk_pkg.sv
../../rtl/tmk_ram_sp.sv
../../rtl/tmk_fifo.sv
../../rtl/tmk_lbuf_ring.sv
tmk_lbuf_ring_proof.sv
