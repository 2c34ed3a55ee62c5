# tmk_vagg with its packet and output stages in tmk_vagg_issue and tmk_vagg_out
# (gate) against the tmk_vagg that held them itself (gold), at the shipping
# configuration.
#
# tmk_vagg_lane is a black box in both designs. Its file did not change, and its
# right-census windows would add about 95 kbit of state that the move does not
# touch. The lane instances keep their names, so eqy pairs the black boxes and
# proves every lane input equal, and the lane sums enter both designs as the
# same free values. tmk_fifo and tmk_credit_fifo are read whole, and no RAM
# wrapper sits below tmk_vagg.
#
# The ports of the new modules give one gate net several names, and eqy takes
# two names of one net for two match points that conflict. So every net keeps
# one name, its register's where it has one.
[gold]
read_slang -DSYNTHESIS --ignore-assertions --blackboxed-module tmk_vagg_lane @GOLD@/rtl/tmk_pkg.sv @GOLD@/rtl/tmk_fifo.sv @GOLD@/rtl/tmk_credit_fifo.sv @GOLD@/rtl/tmk_vagg_lane.sv @GOLD@/rtl/tmk_vagg.sv --top tmk_vagg
prep -top tmk_vagg
setattr -set keep 1 w:*_q
opt_clean -purge

[gate]
read_slang -DSYNTHESIS --ignore-assertions --blackboxed-module tmk_vagg_lane @GATE@/rtl/tmk_pkg.sv @GATE@/rtl/tmk_fifo.sv @GATE@/rtl/tmk_credit_fifo.sv @GATE@/rtl/tmk_vagg_lane.sv @GATE@/rtl/tmk_vagg_issue.sv @GATE@/rtl/tmk_vagg_out.sv @GATE@/rtl/tmk_vagg.sv --top tmk_vagg
prep -top tmk_vagg
setattr -set keep 1 w:*_q
opt_clean -purge

# Registers and nets that moved, under their new paths
[match tmk_vagg]
gold-match /(pkt_valid_q|group_q|code_left_q|weight_q|xc_q|phantom_q|side_q|stage_q|weight_stage_q|weight_value|weight_quad_q|weight_half_q|col_weight_q|group_max|last_group|accept|column_write)/ u_issue.\1
gold-match /u_output\.(.*)/ u_out.u_output.\1
gold-match result u_out.result

# Every partition is one register stage between matched registers
[strategy induction]
use sat
depth 1
