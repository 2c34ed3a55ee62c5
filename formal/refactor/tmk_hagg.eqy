# tmk_hagg after its logic moved into tmk_hagg_slot and tmk_hagg_out (gate,
# @GATE@/rtl) against its version before the move (gold, @GOLD@/rtl), on every output
# and every lane input in every cycle from reset.
#
# The seventeen tmk_hagg_lane instances are black boxes in both designs, so
# the proof covers the moved logic and its wiring to the lanes, and the lanes
# are proved by nothing here. The lane file did not change and the instances
# keep their names, so each lane is a cut point whose inputs are proved equal
# and whose sum is taken as equal. That holds when the lane windows, which have
# no reset, start with the same contents in both designs. tmk_hagg has no RAM
# wrapper. Both designs are read with SYNTHESIS defined, which leaves out the
# assertions, so the proof shows that the synthesized logic is the same.
[options]
# With buffers inserted at aliases, a flattened output port of tmk_hagg_slot
# and the gate wire that it drives become two nets that both match one gold
# net, and partitioning stops
insbuf off

[gold]
read_slang -DSYNTHESIS --blackboxed-module tmk_hagg_lane -y @GOLD@/rtl @GOLD@/rtl/tmk_pkg.sv @GOLD@/rtl/tmk_hagg.sv --top tmk_hagg
prep -flatten -top tmk_hagg

[gate]
read_slang -DSYNTHESIS --blackboxed-module tmk_hagg_lane -y @GATE@/rtl @GATE@/rtl/tmk_pkg.sv @GATE@/rtl/tmk_hagg.sv --top tmk_hagg
prep -flatten -top tmk_hagg

# Ports, lanes and the wires that stayed in tmk_hagg by equal names, then the
# registers and nets that moved under u_slot and u_out, each matched once
[match tmk_hagg]
final-gold-match *
final-gold-match * u_slot.\1
final-gold-match * u_out.\1

# One partition, in which every matched net is an asserted output, so that
# induction at depth 1 assumes all of them equal one cycle back
[partition *]
name all /(?!gen_lane|u_weight_lane$).*/

[strategy induction]
use sby
depth 1
engine smtbmc bitwuzla
