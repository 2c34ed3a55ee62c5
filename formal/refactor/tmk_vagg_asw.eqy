# tmk_vagg of this tree in ASW mode (gate) against tmk_vagg of release 1.0
# (gold, @GOLD@/rtl), at the shipping configuration. The gate is read through
# tmk_vagg_asw, which takes the frame configuration of 1.0 at cfg_i and gives
# tmk_vagg the same fields with sgm_enable, sgm_p1, sgm_p2 and search_offset
# at 0. The wrapper is renamed tmk_vagg, so that eqy pairs it with the gold
# top, and everything below it is named under u_vagg.
#
# tmk_vagg_lane is a black box in both designs, as in tmk_vagg.eqy. Its file
# did not change after 1.0, so each lane is a cut point whose inputs are proved
# equal and whose sum is taken as equal. Both designs are read with SYNTHESIS
# defined, so the assertions are left out.
[gold]
read_slang -DSYNTHESIS --ignore-assertions --blackboxed-module tmk_vagg_lane @GOLD@/rtl/tmk_pkg.sv @GOLD@/rtl/tmk_fifo.sv @GOLD@/rtl/tmk_credit_fifo.sv @GOLD@/rtl/tmk_vagg_lane.sv @GOLD@/rtl/tmk_vagg_issue.sv @GOLD@/rtl/tmk_vagg_out.sv @GOLD@/rtl/tmk_vagg.sv --top tmk_vagg
prep -top tmk_vagg
setattr -set keep 1 w:*_q
opt_clean -purge

[gate]
read_slang -DSYNTHESIS --ignore-assertions --blackboxed-module tmk_vagg_lane @GATE@/rtl/tmk_pkg.sv @GATE@/rtl/tmk_fifo.sv @GATE@/rtl/tmk_credit_fifo.sv @GATE@/rtl/tmk_vagg_lane.sv @GATE@/rtl/tmk_vagg_issue.sv @GATE@/rtl/tmk_vagg_out.sv @GATE@/rtl/tmk_vagg.sv @GATE@/formal/refactor/tmk_asw_pkg.sv @GATE@/formal/refactor/tmk_vagg_asw.sv --top tmk_vagg_asw
rename tmk_vagg_asw tmk_vagg
prep -top tmk_vagg
setattr -set keep 1 w:*_q
opt_clean -purge

# Ports by their own names, then every other net under u_vagg
[match tmk_vagg]
gold-match *
gold-match * u_vagg.\1

# Every partition is one register stage between matched registers
[strategy induction]
use sat
depth 1
