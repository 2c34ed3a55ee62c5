# Access order of the upper-path memories of SGM mode (tmk_sgm_path) under any
# sequence of resets, frame starts, aborts, ASW and SGM frames and input gaps:
# unbounded proofs and reachability covers, one of each per path, on frames of
# 2x3 pixels at 32 levels (one word a column). prove_above_words runs path 2 at
# 48 levels (two words a column, the second with one group), which took 14 to
# 43 minutes in two runs, so make formal leaves it out. Larger frames, and
# frame sizes free at each frame start, did not finish within 9 to 23 minutes.
[tasks]
prove_above
prove_left
prove_right
prove_above_words
cover_above
cover_left
cover_right

[options]
prove_above: mode prove
prove_left: mode prove
prove_right: mode prove
prove_above_words: mode prove
cover_above: mode cover
cover_above: depth 64
cover_left: mode cover
cover_left: depth 64
cover_right: mode cover
cover_right: depth 64
timeout 3600

[engines]
prove_above: abc pdr
prove_left: abc pdr
prove_right: abc pdr
prove_above_words: abc pdr
cover_above: smtbmc boolector
cover_left: smtbmc boolector
cover_right: smtbmc boolector

[script]
prove_above: read_slang -DSYNTHESIS -DFORMAL -y rtl rtl/tmk_pkg.sv tmk_sgm_path_proof.sv --top tmk_sgm_path_proof -G Path=2 -G Columns=2 -G MinWidth=2 -G MinRows=3 -G Rows=3 -G MinLevels=32 -G MaxLevels=32
cover_above: read_slang -DSYNTHESIS -DFORMAL -y rtl rtl/tmk_pkg.sv tmk_sgm_path_proof.sv --top tmk_sgm_path_proof -G Path=2 -G Columns=2 -G MinWidth=2 -G MinRows=3 -G Rows=3 -G MinLevels=32 -G MaxLevels=32
prove_left: read_slang -DSYNTHESIS -DFORMAL -y rtl rtl/tmk_pkg.sv tmk_sgm_path_proof.sv --top tmk_sgm_path_proof -G Path=1 -G Columns=2 -G MinWidth=2 -G MinRows=3 -G Rows=3 -G MinLevels=32 -G MaxLevels=32
cover_left: read_slang -DSYNTHESIS -DFORMAL -y rtl rtl/tmk_pkg.sv tmk_sgm_path_proof.sv --top tmk_sgm_path_proof -G Path=1 -G Columns=2 -G MinWidth=2 -G MinRows=3 -G Rows=3 -G MinLevels=32 -G MaxLevels=32
cover_right: read_slang -DSYNTHESIS -DFORMAL -y rtl rtl/tmk_pkg.sv tmk_sgm_path_proof.sv --top tmk_sgm_path_proof -G Path=3 -G Columns=2 -G MinWidth=2 -G MinRows=3 -G Rows=3 -G MinLevels=32 -G MaxLevels=32
prove_above_words: read_slang -DSYNTHESIS -DFORMAL -y rtl rtl/tmk_pkg.sv tmk_sgm_path_proof.sv --top tmk_sgm_path_proof -G Path=2 -G Columns=2 -G MinWidth=2 -G MinRows=3 -G Rows=3 -G MinLevels=48 -G MaxLevels=48
prove_right: read_slang -DSYNTHESIS -DFORMAL -y rtl rtl/tmk_pkg.sv tmk_sgm_path_proof.sv --top tmk_sgm_path_proof -G Path=3 -G Columns=2 -G MinWidth=2 -G MinRows=3 -G Rows=3 -G MinLevels=32 -G MaxLevels=32
prep -top tmk_sgm_path_proof
memory_map
opt -fast

[files]
rtl ../../rtl
tmk_sgm_path_proof.sv
