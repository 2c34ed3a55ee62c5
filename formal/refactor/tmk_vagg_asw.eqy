# tmk_vagg of this tree in ASW mode (gate) against tmk_vagg of release 1.0
# (gold, @GOLD@/rtl), at the shipping configuration. The gate is read through
# tmk_vagg_asw, which takes the frame configuration of 1.0 at cfg_i and gives
# tmk_vagg the same fields with sgm_enable, sgm_p1, sgm_p2 and search_offset
# at 0. The wrapper is renamed tmk_vagg, so that eqy pairs it with the gold
# top, and everything below it is named under u_vagg. The right-column delay
# is read whole, and at offset 0 it is a bypass.
#
# The lanes are cut points whose inputs are proved equal and whose sums are
# taken as equal. The lane of this tree takes the signed right column
# right_x_i in place of xc_i, so both designs read a lane shim instead of the
# lane file, and each shim passes its ports to the black box
# tmk_vagg_lane_box, which has the ports of 1.0. The shim of this tree gives
# the box right_x_i without its sign bit. That bit is the sign of {0, xc} - 0
# for every packet at offset 0, and this proof does not cover it, so
# tmk_vagg_lane_asw.eqy proves the lane of this tree with right_x_i = {0, xc}
# equal to the lane of 1.0. Both designs are read with SYNTHESIS defined, so
# the assertions are left out.
[gold]
read_slang -DSYNTHESIS --ignore-assertions --blackboxed-module tmk_vagg_lane_box @GOLD@/rtl/tmk_pkg.sv @GOLD@/rtl/tmk_fifo.sv @GOLD@/rtl/tmk_credit_fifo.sv @GATE@/formal/refactor/tmk_vagg_lane_box.sv @GATE@/formal/refactor/tmk_vagg_lane_release.sv @GOLD@/rtl/tmk_vagg_issue.sv @GOLD@/rtl/tmk_vagg_out.sv @GOLD@/rtl/tmk_vagg.sv --top tmk_vagg
prep -flatten -top tmk_vagg
setattr -set keep 1 w:*_q
opt_clean -purge

[gate]
read_slang -DSYNTHESIS --ignore-assertions --blackboxed-module tmk_vagg_lane_box @GATE@/rtl/tmk_pkg.sv @GATE@/rtl/tmk_fifo.sv @GATE@/rtl/tmk_credit_fifo.sv @GATE@/rtl/tmk_ram_sp.sv @GATE@/rtl/tmk_vagg_delay.sv @GATE@/formal/refactor/tmk_vagg_lane_box.sv @GATE@/formal/refactor/tmk_vagg_lane_asw.sv @GATE@/rtl/tmk_vagg_issue.sv @GATE@/rtl/tmk_vagg_out.sv @GATE@/rtl/tmk_vagg.sv @GATE@/formal/refactor/tmk_asw_pkg.sv @GATE@/formal/refactor/tmk_vagg_asw.sv --top tmk_vagg_asw
rename tmk_vagg_asw tmk_vagg
prep -flatten -top tmk_vagg
opt -full
setattr -set keep 1 w:*_q
opt_clean -purge

# Ports by their own names, then every other net under u_vagg. The packet
# column of 1.0 is the low bits of the signed right column.
[match tmk_vagg]
gold-match *
gold-match * u_vagg.\1
gold-match u_issue.xc_q u_vagg.u_issue.right_x_q

# Every partition is one register stage between matched registers
[strategy induction]
use sat
depth 1
