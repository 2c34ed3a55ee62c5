# m050 (reset value of the beat counts in tmk_mesh_fetch): miter against the
# original at the shipping configuration and camera 0, for widths up to the
# specified 1280, unbounded proof by induction
[options]
mode prove
depth 2
timeout 1200

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -y rtl rtl/tmk_pkg.sv tmk_mesh_fetch_mutant.sv tmk_mesh_fetch_equiv.sv --top tmk_mesh_fetch_equiv
prep -top tmk_mesh_fetch_equiv

[files]
rtl ../../rtl
../../build/formal/equiv/m050/tmk_mesh_fetch_mutant.sv
tmk_mesh_fetch_equiv.sv
