# tmk_post_write with the frame-end fault (either plane done instead of both)
# against the original, in a miter with the packers of tmk_post at their
# shipping sizes. Unbounded proof by induction.
[options]
mode prove
depth 1
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -y rtl rtl/tmk_pkg.sv tmk_post_write_mutant.sv tmk_post_write_equiv.sv --top tmk_post_write_equiv
prep -top tmk_post_write_equiv

[files]
rtl ../../rtl
../../build/formal/equiv/frame_end/tmk_post_write_mutant.sv
tmk_post_write_equiv.sv
