# m022 (reset value of beat_tag_q in tmk_rd) at the shipping configuration.
# The beat payload counts only under its valid.
[gold]
read_slang -DSYNTHESIS -y rtl rtl/tmk_pkg.sv rtl/tmk_rd.sv formal/equiv/tmk_rd_env.sv --top tmk_rd_env
prep -top tmk_rd_env

[gate]
read_slang -DSYNTHESIS -y rtl rtl/tmk_pkg.sv build/formal/equiv/m022/tmk_rd.sv formal/equiv/tmk_rd_env.sv --top tmk_rd_env
prep -top tmk_rd_env

# The tag keeps its reset value until the first beat, so neither it nor the
# unmasked beat is a match point
[match *]
gold-nomatch u_rd.beat_tag_q
gold-nomatch u_rd.beat_o
gold-nomatch beat

# One partition, in which every matched net is an asserted output, so that
# induction at depth 1 assumes all of them equal one cycle back
[partition *]
name all *

[strategy induction]
use sby
depth 1
engine smtbmc bitwuzla
