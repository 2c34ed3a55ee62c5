# m022 (reset value of beat_tag_q in tmk_rd): miter against the original at the
# shipping configuration, unbounded proof by induction
[options]
mode prove
depth 2
timeout 1200

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -y rtl rtl/tmk_pkg.sv tmk_rd_mutant.sv tmk_rd_equiv.sv --top tmk_rd_equiv
prep -top tmk_rd_equiv

[files]
rtl ../../rtl
../../build/formal/equiv/m022/tmk_rd_mutant.sv
tmk_rd_equiv.sv
