# Access order of the upper-path memories of SGM mode (tmk_sgm_path) under
# any sequence of resets, frame starts, aborts, frame sizes, level counts and
# input gaps: unbounded proofs, one task per path, and reachability covers.
[tasks]
fixed_above
prove_above
prove_left
prove_right
cover_above

[options]
fixed_above: mode prove
prove_above: mode prove
prove_left: mode prove
prove_right: mode prove
cover_above: mode cover
cover_above: depth 120
timeout 3600

[engines]
fixed_above: abc pdr
prove_above: abc pdr
prove_left: abc pdr
prove_right: abc pdr
cover_above: smtbmc boolector

[script]
fixed_above: read_slang -DSYNTHESIS -DFORMAL -y rtl rtl/tmk_pkg.sv tmk_sgm_path_proof.sv --top tmk_sgm_path_proof -G Path=2 -G MinWidth=4 -G MinRows=3 -G MinDisp=128
prove_above: read_slang -DSYNTHESIS -DFORMAL -y rtl rtl/tmk_pkg.sv tmk_sgm_path_proof.sv --top tmk_sgm_path_proof -G Path=2
cover_above: read_slang -DSYNTHESIS -DFORMAL -y rtl rtl/tmk_pkg.sv tmk_sgm_path_proof.sv --top tmk_sgm_path_proof -G Path=2
prove_left: read_slang -DSYNTHESIS -DFORMAL -y rtl rtl/tmk_pkg.sv tmk_sgm_path_proof.sv --top tmk_sgm_path_proof -G Path=1
prove_right: read_slang -DSYNTHESIS -DFORMAL -y rtl rtl/tmk_pkg.sv tmk_sgm_path_proof.sv --top tmk_sgm_path_proof -G Path=3
prep -top tmk_sgm_path_proof
memory_map
opt -fast

[files]
rtl ../../rtl
tmk_sgm_path_proof.sv
