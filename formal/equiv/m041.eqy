# m041 (the condition of the configuration check in tmk_hagg_lane) at the
# disparity lane parameters of the shipping tmk_hagg, one window row per group.
# m041_weight.eqy takes the weight lane. The check is false there with either
# operator, so the elaborated logic is the same. At other parameters the mutant
# lets some configurations through that the original stops, which no proof at
# the shipping configuration can see.
[gold]
read_slang -DSYNTHESIS -y rtl rtl/tmk_pkg.sv rtl/tmk_hagg_lane.sv --top tmk_hagg_lane
prep -top tmk_hagg_lane

[gate]
read_slang -DSYNTHESIS -y rtl rtl/tmk_pkg.sv build/formal/equiv/m041/tmk_hagg_lane.sv --top tmk_hagg_lane
prep -top tmk_hagg_lane

# Every partition is one register stage, proved by temporal induction
[strategy induction]
use sat
depth 1
