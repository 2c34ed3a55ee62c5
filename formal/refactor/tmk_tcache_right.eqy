# tmk_tcache.eqy at the parameters of the right cache in the shipping
# configuration (Right set, the in-order FIFO at Cfg.RightFifoDepth), as
# tmk_top gives them. Everything else is as in tmk_tcache.eqy.
[gold]
read_slang -DSYNTHESIS --keep-hierarchy -y @GOLD@/rtl @GOLD@/rtl/tmk_pkg.sv @GOLD@/rtl/tmk_tcache.sv --top tmk_tcache -G Right=1 -G FifoDepth=tmk_pkg::TmkDefaultCfg.RightFifoDepth
blackbox tmk_tcache_tag$* tmk_tcache_miss$* tmk_tcache_data$*
hierarchy -top tmk_tcache
prep -flatten -top tmk_tcache

[gate]
read_slang -DSYNTHESIS --keep-hierarchy -y @GATE@/rtl @GATE@/rtl/tmk_pkg.sv @GATE@/rtl/tmk_tcache.sv --top tmk_tcache -G Right=1 -G FifoDepth=tmk_pkg::TmkDefaultCfg.RightFifoDepth
blackbox tmk_tcache_tag$* tmk_tcache_miss$* tmk_tcache_data$*
hierarchy -top tmk_tcache
prep -flatten -top tmk_tcache

# Port aliases of the flattened tmk_tcache_fifo would otherwise give an input
# of a part two names in the gate, which the partitioner takes for conflicting
# matches
[options]
insbuf off

# The FIFO registers keep their names below the new instance, and the
# in-order FIFO is now u_entry
[match tmk_tcache]
gold-match u_input.*_q u_fifo.u_input.\1_q
gold-match u_fifo.*_q u_fifo.u_entry.\1_q

# The storage of each FIFO forms one partition, because one partition for each
# of its bit groups (1,408 in the in-order FIFO) spends most of an hour
# starting solvers
[partition tmk_tcache]
name entry_data u_fifo.entry_q
name input_data u_input.entry_q

[strategy sat]
use sat
depth 2
