# tmk_sgm after its input register moved into tmk_sgm_in, and its side fields,
# sum, output FIFO and ASW pass-through into tmk_sgm_out (gate), against
# tmk_sgm before the move (gold), at the shipping configuration. Both are read
# with SYNTHESIS defined, so the assertion blocks are left out.
#
# tmk_sgm_left and tmk_sgm_path are black boxes in both designs. The move did
# not touch them and the instances keep their names, so each path is a cut
# point whose inputs are proved equal and whose outputs are taken as equal.
# Their own later changes are outside this proof.
# This also keeps the path RAM wrappers out of the proof. tmk_skid and
# tmk_credit_fifo are read whole.
[options]
# A flattened output port of a new module and the gate wire that it drives
# would otherwise become two nets that match one gold net
insbuf off

[gold]
read_slang -DSYNTHESIS --blackboxed-module tmk_sgm_left --blackboxed-module tmk_sgm_path -y @GOLD@/rtl @GOLD@/rtl/tmk_pkg.sv @GOLD@/rtl/tmk_sgm.sv --top tmk_sgm
prep -flatten -top tmk_sgm

[gate]
read_slang -DSYNTHESIS --blackboxed-module tmk_sgm_left --blackboxed-module tmk_sgm_path -y @GATE@/rtl @GATE@/rtl/tmk_pkg.sv @GATE@/rtl/tmk_sgm.sv --top tmk_sgm
prep -flatten -top tmk_sgm

# The registers and nets that moved keep their names below u_in and u_out
[match tmk_sgm]
gold-match /(running_q|in_valid_q|in_q|in_flags_q|accept|take|sgm_ready)/ u_in.\1
gold-match /(side_q|result|sum_group|head|stage_valid|sum_valid|pass_group|pass_out_valid)/ u_out.\1
gold-match /u_pass\.(.*)/ u_out.u_pass.\1
gold-match /u_output\.(.*)/ u_out.u_output.\1

[strategy sat]
use sat
depth 2
