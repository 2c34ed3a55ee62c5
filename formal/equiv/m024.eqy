# m024 (no-hit default of hit_way in tmk_tcache_tag) at a 2 KB cache with the
# shipping 4 ways and 64-byte lines, as the left tile cache instantiates the
# stage. The shipping 16 KB passes too but takes minutes, so the smaller size
# only keeps make formal short.
[gold]
read_slang -DSYNTHESIS -y rtl rtl/tmk_pkg.sv rtl/tmk_tcache_tag.sv formal/equiv/tmk_tcache_tag_env.sv --top tmk_tcache_tag_env -G CacheBytes=2048
prep -top tmk_tcache_tag_env

[gate]
read_slang -DSYNTHESIS -y rtl rtl/tmk_pkg.sv build/formal/equiv/m024/tmk_tcache_tag.sv formal/equiv/tmk_tcache_tag_env.sv --top tmk_tcache_tag_env -G CacheBytes=2048
prep -top tmk_tcache_tag_env

# The hit way differs between the copies when no way hits and is read only
# under a hit, so neither it nor the hit is a match point
[match *]
gold-nomatch u_tag.hit_way
gold-nomatch u_tag.hit

# One partition, in which every matched net is an asserted output, so that
# induction at depth 1 assumes all of them equal one cycle back
[partition *]
name all *

[strategy induction]
use sby
depth 1
engine smtbmc bitwuzla
