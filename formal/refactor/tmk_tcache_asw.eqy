# tmk_tcache of this tree with the SGM fields and the search offset at 0
# (gate) against tmk_tcache of release 1.0 (gold, @GOLD@/rtl), with the
# parameters of the left cache in the shipping configuration.
# tmk_tcache_right_asw.eqy repeats the proof for the right cache. No file of
# the cache changed after 1.0, but the package widened tmk_frame_cfg_t, so the
# gate is read through tmk_tcache_asw, which takes the frame configuration of
# 1.0 at cfg_i. The wrapper is renamed tmk_tcache, so that eqy pairs it with
# the gold top, and everything below it is named under u_tcache. Both designs
# are read with SYNTHESIS defined, so the assertions are left out.
#
# tmk_tcache_tag and tmk_tcache_data are black boxes in both designs, as in
# tmk_tcache.eqy, and the RAM wrappers go with tmk_tcache_data. read_slang
# names each module after its instance path, so the two black boxes of the
# gate take the names of the gold ones, which eqy needs to pair them.
# tmk_tcache_miss takes the whole frame configuration, whose width differs
# between the two designs, so it is read whole, and the proof meets the
# configuration only at the port of the wrapper.
[gold]
read_slang -DSYNTHESIS --keep-hierarchy -y @GOLD@/rtl @GOLD@/rtl/tmk_pkg.sv @GOLD@/rtl/tmk_tcache.sv --top tmk_tcache
blackbox tmk_tcache_tag$* tmk_tcache_data$*
hierarchy -top tmk_tcache
prep -flatten -top tmk_tcache

[gate]
read_slang -DSYNTHESIS --keep-hierarchy -y @GATE@/rtl @GATE@/rtl/tmk_pkg.sv @GATE@/rtl/tmk_tcache.sv @GATE@/formal/refactor/tmk_asw_pkg.sv @GATE@/formal/refactor/tmk_tcache_asw.sv --top tmk_tcache_asw
blackbox tmk_tcache_tag$* tmk_tcache_data$*
rename tmk_tcache_tag$tmk_tcache_asw.u_tcache.u_tag tmk_tcache_tag$tmk_tcache.u_tag
rename tmk_tcache_data$tmk_tcache_asw.u_tcache.u_data tmk_tcache_data$tmk_tcache.u_data
chtype -map tmk_tcache_tag$tmk_tcache_asw.u_tcache.u_tag tmk_tcache_tag$tmk_tcache.u_tag
chtype -map tmk_tcache_data$tmk_tcache_asw.u_tcache.u_data tmk_tcache_data$tmk_tcache.u_data
hierarchy -top tmk_tcache_asw
prep -flatten -top tmk_tcache_asw
rename tmk_tcache_asw tmk_tcache
hierarchy -top tmk_tcache

# Port aliases of the flattened modules would otherwise give an input of a
# part two names in the gate, which the partitioner takes for conflicting
# matches
[options]
insbuf off

# Ports by their own names, then every other net under u_tcache, except the
# frame configuration inside the unit, which has the layout of this tree
[match tmk_tcache]
final-gold-match *
gold-nomatch /.*\.cfg_i/
final-gold-match * u_tcache.\1

# The storage of each FIFO forms one partition, as in tmk_tcache.eqy
[partition tmk_tcache]
name entry_data u_fifo.u_entry.entry_q
name input_data u_fifo.u_input.entry_q

[strategy sat]
use sat
depth 2
