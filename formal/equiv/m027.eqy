# m027 (enable of the row-length counter in the assertion block of
# tmk_cwgt_census) at the shipping configuration. Both copies are read with
# SYNTHESIS defined, which leaves out the assertion block that holds the line,
# so the proof shows that the synthesized logic is the same, not that the
# row-length assertion still checks.
[gold]
read_slang -DSYNTHESIS -y rtl rtl/tmk_pkg.sv rtl/tmk_cwgt_census.sv --top tmk_cwgt_census
prep -top tmk_cwgt_census

[gate]
read_slang -DSYNTHESIS -y rtl rtl/tmk_pkg.sv build/formal/equiv/m027/tmk_cwgt_census.sv --top tmk_cwgt_census
prep -top tmk_cwgt_census

# One partition, in which every matched net is an asserted output, so that
# induction at depth 1 assumes all of them equal one cycle back
[partition *]
name all *

[strategy induction]
use sby
depth 1
engine smtbmc bitwuzla
