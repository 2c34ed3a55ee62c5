# m041 at the weight lane parameters of the shipping tmk_hagg, a single group
[gold]
read_slang -DSYNTHESIS -y rtl rtl/tmk_pkg.sv rtl/tmk_hagg_lane.sv --top tmk_hagg_lane -G Groups=1
prep -top tmk_hagg_lane

[gate]
read_slang -DSYNTHESIS -y rtl rtl/tmk_pkg.sv build/formal/equiv/m041/tmk_hagg_lane.sv --top tmk_hagg_lane -G Groups=1
prep -top tmk_hagg_lane

# Every partition is one register stage, proved by temporal induction
[strategy induction]
use sat
depth 1
