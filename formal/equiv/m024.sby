# m024 (no-hit default of hit_way in tmk_tcache_tag): miter against the original,
# unbounded proof by induction. The cache is 2 KB with the shipping 4 ways and
# 64-byte lines, because the induction at 16 KB did not finish in 20 minutes.
[options]
mode prove
depth 1
timeout 1200

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -y rtl rtl/tmk_pkg.sv tmk_tcache_tag_mutant.sv tmk_tcache_tag_equiv.sv --top tmk_tcache_tag_equiv -G CacheBytes=2048
prep -top tmk_tcache_tag_equiv

[files]
rtl ../../rtl
../../build/formal/equiv/m024/tmk_tcache_tag_mutant.sv
tmk_tcache_tag_equiv.sv
