# m040 (reset value of expected_group_q, which only the group-order assertion
# of tmk_hagg reads) at the shipping configuration. Both copies are read with
# SYNTHESIS defined, which leaves out the assertion block that holds the line,
# so the proof shows that the synthesized logic is the same, not that the
# assertion still checks.
#
# The lanes are black boxes. tmk_hagg_lane.sv is the same file in both copies,
# so each lane instance is a cut point whose inputs are proved equal and whose
# outputs are taken as equal, which holds when the lane registers without
# reset start with the same contents in both copies.
[gold]
read_slang -DSYNTHESIS --blackboxed-module tmk_hagg_lane -y rtl rtl/tmk_pkg.sv rtl/tmk_hagg.sv --top tmk_hagg
prep -top tmk_hagg

[gate]
read_slang -DSYNTHESIS --blackboxed-module tmk_hagg_lane -y rtl rtl/tmk_pkg.sv build/formal/equiv/m040/tmk_hagg.sv --top tmk_hagg
prep -top tmk_hagg

# One partition, in which every matched net is an asserted output, so that
# induction at depth 1 assumes all of them equal one cycle back
[partition *]
name all /(?!gen_lane|u_weight_lane$).*/

[strategy induction]
use sby
depth 1
engine smtbmc bitwuzla
