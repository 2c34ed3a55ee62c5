# tmk_sel after its input register and candidate masks moved into
# tmk_sel_head, and its left result FIFO, left credit count and output gating
# into tmk_sel_output (gate), against tmk_sel at REFACTOR_BASE (gold), at the
# shipping configuration. Both are read with SYNTHESIS defined, so the
# assertion blocks are left out.
#
# tmk_sel_tree, tmk_sel_finish, tmk_sel_norm and tmk_sel_ring are black boxes
# in both designs. Their files did not change, and they hold most of the
# unit's cells, so each instance is a cut point whose inputs are proved equal
# and whose outputs are taken as equal. tmk_sel instantiates no RAM wrapper.
# The merge stage tmk_sel_best with tmk_sel_merge, and the tmk_fifo of the left
# results, are small and stay in, so every path through them is proved too.
[gold]
read_slang -DSYNTHESIS --blackboxed-module tmk_sel_tree --blackboxed-module tmk_sel_finish --blackboxed-module tmk_sel_norm --blackboxed-module tmk_sel_ring -y @GOLD@/rtl @GOLD@/rtl/tmk_pkg.sv @GOLD@/rtl/tmk_sel.sv --top tmk_sel
prep -flatten -top tmk_sel

[gate]
read_slang -DSYNTHESIS --blackboxed-module tmk_sel_tree --blackboxed-module tmk_sel_finish --blackboxed-module tmk_sel_norm --blackboxed-module tmk_sel_ring -y @GATE@/rtl @GATE@/rtl/tmk_pkg.sv @GATE@/rtl/tmk_sel.sv --top tmk_sel
prep -flatten -top tmk_sel

# The ports of the new modules name the same bits as the nets of tmk_sel, and
# the buffer chains that eqy inserts by default then give one input of a black
# box two gate names, which the partitioner rejects as a conflicting match
[options]
insbuf off

# The registers that moved keep their names below the new instances
[match tmk_sel]
gold-match head_q u_head.head_q
gold-match head_valid_q u_head.head_valid_q
gold-match left_count_q u_output.left_count_q
gold-match u_left_fifo.*_q u_output.u_left_fifo.\1_q

[strategy sat]
use sat
depth 2
