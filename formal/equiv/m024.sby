# m024 (no-hit default of hit_way in tmk_tcache_tag): miter against the original
# at the shipping configuration, unbounded proof by induction
[options]
mode prove
depth 1
timeout 1200

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -y rtl rtl/tmk_pkg.sv tmk_tcache_tag_mutant.sv tmk_tcache_tag_equiv.sv --top tmk_tcache_tag_equiv
prep -top tmk_tcache_tag_equiv

[files]
rtl ../../rtl
../../build/formal/equiv/m024/tmk_tcache_tag_mutant.sv
tmk_tcache_tag_equiv.sv
