# m014 (reset value of x_q in tmk_post_lr): miter against the original at the
# shipping history and delay depth, unbounded proof by induction. The delay
# RAM is mapped to registers, because with the RAM as an array the induction
# takes several minutes.
[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -y rtl rtl/tmk_pkg.sv tmk_post_lr_mutant.sv tmk_post_lr_equiv.sv --top tmk_post_lr_equiv
prep -top tmk_post_lr_equiv
memory_map
opt -fast

[files]
rtl ../../rtl
../../build/formal/equiv/m014/tmk_post_lr_mutant.sv
tmk_post_lr_equiv.sv
