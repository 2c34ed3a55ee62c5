# tmk_tcache after its frame flush, input skid, in-order sample FIFO and
# sample ready moved into tmk_tcache_fifo (gate), against tmk_tcache at
# REFACTOR_BASE (gold), with the parameters of the left cache in the shipping
# configuration. tmk_tcache_right.eqy repeats the proof for the right cache.
# Both designs are read with SYNTHESIS defined, so the assertions are left out.
#
# tmk_tcache_tag, tmk_tcache_miss and tmk_tcache_data are black boxes in both
# designs, and the RAM wrappers go with tmk_tcache_data. Their files did not
# change, so each instance is a cut point whose inputs are proved equal and
# whose outputs are taken as equal. read_slang cannot black-box a module with
# a type parameter, so the design is read with its hierarchy and the three
# parts are emptied after. The two tmk_fifo instances are not black boxes, so
# every path through them is proved.
[gold]
read_slang -DSYNTHESIS --keep-hierarchy -y @GOLD@/rtl @GOLD@/rtl/tmk_pkg.sv @GOLD@/rtl/tmk_tcache.sv --top tmk_tcache
blackbox tmk_tcache_tag$* tmk_tcache_miss$* tmk_tcache_data$*
hierarchy -top tmk_tcache
prep -flatten -top tmk_tcache

[gate]
read_slang -DSYNTHESIS --keep-hierarchy -y @GATE@/rtl @GATE@/rtl/tmk_pkg.sv @GATE@/rtl/tmk_tcache.sv --top tmk_tcache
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
