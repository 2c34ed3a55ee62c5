# tmk_sel of this tree with the SGM fields and the search offset at 0 (gate)
# against tmk_sel of release 1.0 (gold, @GOLD@/rtl), at the shipping
# configuration. The file of tmk_sel did not change after 1.0 and reads no SGM
# field, but the package widened tmk_frame_cfg_t, so the gate is read through
# tmk_sel_asw, which takes the frame configuration of 1.0 at cfg_i. The
# wrapper is renamed tmk_sel, so that eqy pairs it with the gold top, and
# everything below it is named under u_sel. The whole disparities of the
# results (d1 and the right disparity) gained a top bit for the search offset,
# so the wrapper gives them in the layout of 1.0 with that bit dropped. The
# proof therefore does not show that the bit is 0, which simulation checks.
#
# tmk_sel_tree, tmk_sel_finish, tmk_sel_norm and tmk_sel_ring are black boxes
# in both designs, as in tmk_sel.eqy, and their inputs are proved equal. Both
# designs are read with SYNTHESIS defined, so the assertions are left out.
[options]
insbuf off

[gold]
read_slang -DSYNTHESIS --blackboxed-module tmk_sel_tree --blackboxed-module tmk_sel_finish --blackboxed-module tmk_sel_norm --blackboxed-module tmk_sel_ring -y @GOLD@/rtl @GOLD@/rtl/tmk_pkg.sv @GOLD@/rtl/tmk_sel.sv --top tmk_sel
prep -flatten -top tmk_sel

[gate]
read_slang -DSYNTHESIS --blackboxed-module tmk_sel_tree --blackboxed-module tmk_sel_finish --blackboxed-module tmk_sel_norm --blackboxed-module tmk_sel_ring -y @GATE@/rtl @GATE@/rtl/tmk_pkg.sv @GATE@/rtl/tmk_sel.sv @GATE@/formal/refactor/tmk_asw_pkg.sv @GATE@/formal/refactor/tmk_sel_asw.sv --top tmk_sel_asw
rename tmk_sel_asw tmk_sel
prep -flatten -top tmk_sel

# Ports by their own names, then every other net under u_sel
[match tmk_sel]
final-gold-match *
final-gold-match * u_sel.\1

[strategy sat]
use sat
depth 2
