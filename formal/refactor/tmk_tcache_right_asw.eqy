# tmk_tcache_asw.eqy at the parameters of the right cache in the shipping
# configuration (Right set, the in-order FIFO at Cfg.RightFifoDepth), as
# tmk_top gives them. Everything else is as in tmk_tcache_asw.eqy.
[gold]
read_slang -DSYNTHESIS --keep-hierarchy -y @GOLD@/rtl @GOLD@/rtl/tmk_pkg.sv @GOLD@/rtl/tmk_tcache.sv --top tmk_tcache -G Right=1 -G FifoDepth=tmk_pkg::TmkDefaultCfg.RightFifoDepth
blackbox tmk_tcache_tag$* tmk_tcache_data$*
hierarchy -top tmk_tcache
prep -flatten -top tmk_tcache

[gate]
read_slang -DSYNTHESIS --keep-hierarchy -y @GATE@/rtl @GATE@/rtl/tmk_pkg.sv @GATE@/rtl/tmk_tcache.sv @GATE@/formal/refactor/tmk_asw_pkg.sv @GATE@/formal/refactor/tmk_tcache_asw.sv --top tmk_tcache_asw -G Right=1 -G FifoDepth=tmk_pkg::TmkDefaultCfg.RightFifoDepth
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
