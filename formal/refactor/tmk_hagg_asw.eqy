# tmk_hagg of this tree in ASW mode (gate) against tmk_hagg of release 1.0
# (gold, @GOLD@/rtl), on every output and every lane input in every cycle from
# reset. The gate is read through tmk_hagg_asw, which takes the frame
# configuration of 1.0 at cfg_i and gives tmk_hagg the same fields with
# sgm_enable, sgm_p1, sgm_p2 and search_offset at 0. The wrapper is renamed
# tmk_hagg, so that eqy pairs it with the gold top, and everything below it is
# named under u_hagg.
#
# The seventeen tmk_hagg_lane instances are black boxes in both designs, as in
# tmk_hagg.eqy. The lane file did not change after 1.0, so each lane is a cut
# point whose inputs are proved equal and whose sum is taken as equal. Both
# designs are read with SYNTHESIS defined, which leaves out the assertions.
[options]
insbuf off

[gold]
read_slang -DSYNTHESIS --blackboxed-module tmk_hagg_lane -y @GOLD@/rtl @GOLD@/rtl/tmk_pkg.sv @GOLD@/rtl/tmk_hagg.sv --top tmk_hagg
prep -flatten -top tmk_hagg

[gate]
read_slang -DSYNTHESIS --blackboxed-module tmk_hagg_lane -y @GATE@/rtl @GATE@/rtl/tmk_pkg.sv @GATE@/rtl/tmk_hagg.sv @GATE@/formal/refactor/tmk_asw_pkg.sv @GATE@/formal/refactor/tmk_hagg_asw.sv --top tmk_hagg_asw
rename tmk_hagg_asw tmk_hagg
prep -flatten -top tmk_hagg

# Ports by their own names, then every other net under u_hagg. The frame
# configuration inside the unit has the layout of this tree, so its names are
# left unmatched and the proof meets it only at the port of the wrapper.
[match tmk_hagg]
final-gold-match *
gold-nomatch /.*\.cfg_i/
final-gold-match * u_hagg.\1

# One partition, in which every matched net is an asserted output, so that
# induction at depth 1 assumes all of them equal one cycle back
[partition *]
name all /(?!gen_lane|u_weight_lane$).*/

[strategy induction]
use sby
depth 1
engine smtbmc bitwuzla
