# m040 (reset value of expected_group_q, which only the group-order assertion
# of tmk_hagg_slot reads) at the shipping configuration. Both copies are read
# with SYNTHESIS defined, which leaves out the assertion block that holds the
# line, so the proof shows that the synthesized logic is the same, not that the
# assertion still checks.
#
# The line moved with the input register of tmk_hagg into tmk_hagg_slot, whose
# outputs are everything that the lanes and tmk_hagg_out see of it. It holds no
# lane, so nothing is black-boxed.
[gold]
read_slang -DSYNTHESIS -y rtl rtl/tmk_pkg.sv rtl/tmk_hagg_slot.sv --top tmk_hagg_slot
prep -top tmk_hagg_slot

[gate]
read_slang -DSYNTHESIS -y rtl rtl/tmk_pkg.sv build/formal/equiv/m040/tmk_hagg_slot.sv --top tmk_hagg_slot
prep -top tmk_hagg_slot

# One partition, in which every matched net is an asserted output, so that
# induction at depth 1 assumes all of them equal one cycle back
[partition *]
name all *

[strategy induction]
use sby
depth 1
engine smtbmc bitwuzla
