# Right-column delay under any sequence of resets, flushes, offsets, codes and
# input gaps, at 8 entries of 4 bits: an unbounded proof (abc pdr) that every
# step gets the codes written exactly o steps before for every o from 0 to 7,
# and reachability covers of o = 1 and o = 7
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24
timeout 1800

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang -DSYNTHESIS -DFORMAL rtl/tmk_pkg.sv rtl/tmk_ram_sp.sv rtl/tmk_vagg_delay.sv tmk_vagg_delay_proof.sv --top tmk_vagg_delay_proof
prep -top tmk_vagg_delay_proof
memory_map
opt -fast

[files]
rtl ../../rtl
tmk_vagg_delay_proof.sv
