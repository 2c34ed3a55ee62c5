# The vertical-pass lane of this tree (gate) against the lane of release 1.0
# (gold, @GOLD@/rtl), at the shipping configuration, with the signed right
# column right_x_i of this tree at {0, xc}, its value at offset 0. The gate is
# read through tmk_vagg_lane_xc, which has the ports of 1.0 and is renamed
# tmk_vagg_lane, so everything below it is named under u_lane. This closes the
# cut of tmk_vagg_asw.eqy, where both designs take the lane as a black box.
# Both designs are read with SYNTHESIS defined, so the assertions are left out.
[gold]
read_slang -DSYNTHESIS --ignore-assertions @GOLD@/rtl/tmk_pkg.sv @GOLD@/rtl/tmk_vagg_lane.sv --top tmk_vagg_lane
prep -top tmk_vagg_lane
setattr -set keep 1 w:*_q
opt_clean -purge

[gate]
read_slang -DSYNTHESIS --ignore-assertions @GATE@/rtl/tmk_pkg.sv @GATE@/rtl/tmk_vagg_lane.sv @GATE@/formal/refactor/tmk_vagg_lane_xc.sv --top tmk_vagg_lane_xc
rename tmk_vagg_lane_xc tmk_vagg_lane_gate
prep -flatten -top tmk_vagg_lane_gate
rename tmk_vagg_lane_gate tmk_vagg_lane
setattr -set keep 1 w:*_q
opt_clean -purge

# Ports by their own names, then every other net under u_lane
[match tmk_vagg_lane]
gold-match *
gold-match * u_lane.\1

# Every partition is one register stage between matched registers
[strategy induction]
use sat
depth 1
