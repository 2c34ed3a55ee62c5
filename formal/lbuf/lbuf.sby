# Line-buffer ring under any sequence of frame starts, aborts and resets:
# unbounded proofs (abc pdr) and reachability covers. The first pair runs at
# 3x5 pixels on 4 banks. The census pair runs at the census ring's 8 banks and
# reach 3, with its row pad of 3 and no frame pad, on 2x9 pixels: two columns
# for the column-level flow control, and the fewest rows in which the writer
# wraps onto a bank that the reader still needs.
#
# The aggregation ring has 32 banks, reach 15, no row pad, a frame pad of 15
# and a pixel period from 2 to 8. At that size abc pdr did not finish, so the
# agg pair keeps its shape (banks twice the reach plus 2, no row pad, a frame
# pad equal to the reach, the writer wrapping in the last row) at 8 banks and
# reach 3 on 2x9 pixels, and takes a free pixel period from 2 to 8 at each
# frame start. Words there carry one watched bit instead of a tag. The frame
# bound alone holds at the full size: from a frame start at full rate the ring
# is deterministic, so agg_bound proves it by k-induction on the control,
# which is all that is left once the other assertions are removed.
[tasks]
prove
cover
census_prove
census_cover
agg_prove
agg_cover
agg_bound

# The covers run at full rate, where a frame takes 43 cycles at the small size,
# 72 at the census size and 48 at the agg size. A cover once reached stays
# reachable, so each task searches only the steps just before its depth: two
# frames end at step 87 at the earliest, one census frame, a census restart
# and a census abort at steps 73, 75 and 76, and the same agg covers at steps
# 49, 51 and 52. Proving the earlier steps empty would take most of the run and
# find no cover that these steps miss.
[options]
prove: mode prove
cover: mode cover
cover: depth 96
cover: skip 86
census_prove: mode prove
census_cover: mode cover
census_cover: depth 79
census_cover: skip 76
# A proof takes about 6 minutes of one core at the small size and 10 at the
# census size. CI runs them beside the other targets, so the limits leave room
# for a shared machine.
~census_prove: timeout 3600
census_prove: timeout 7200
# Each agg task takes under 3 minutes of one core.
agg_prove: mode prove
agg_cover: mode cover
agg_cover: depth 55
agg_cover: skip 52
agg_bound: mode prove
agg_bound: depth 184

# abc pdr is the fastest engine that proves census_prove. k-induction in
# smtbmc fails there, because input gaps let an unreachable state last for as
# many steps as the induction looks back. The covers reach the same steps
# with boolector as with yices in half the time or less.
[engines]
prove: abc pdr
cover: smtbmc boolector
census_prove: abc pdr
census_cover: smtbmc boolector
agg_prove: abc pdr
agg_cover: smtbmc boolector
# The only assumption of agg_bound is the reset in the first cycle, so no step
# can be vacuous, and skipping the check for it saves about 40% of the run.
agg_bound: smtbmc --nopresat yices

[script]
prove: read_slang -DSYNTHESIS -DFORMAL -y rtl rtl/tmk_pkg.sv tmk_lbuf_ring_proof.sv --top tmk_lbuf_ring_proof
cover: read_slang -DSYNTHESIS -DFORMAL -DCOVER_RUN -y rtl rtl/tmk_pkg.sv tmk_lbuf_ring_proof.sv --top tmk_lbuf_ring_proof
census_prove: read_slang -DSYNTHESIS -DFORMAL -y rtl rtl/tmk_pkg.sv tmk_lbuf_ring_proof.sv --top tmk_lbuf_ring_proof -G Banks=8 -G Reach=3 -G RowPad=3 -G FramePad=0 -G Height=9 -G Width=2 -G FrameCycles=72 -G CoverFrames=1
census_cover: read_slang -DSYNTHESIS -DFORMAL -DCOVER_RUN -y rtl rtl/tmk_pkg.sv tmk_lbuf_ring_proof.sv --top tmk_lbuf_ring_proof -G Banks=8 -G Reach=3 -G RowPad=3 -G FramePad=0 -G Height=9 -G Width=2 -G FrameCycles=72 -G CoverFrames=1
agg_prove: read_slang -DSYNTHESIS -DFORMAL -y rtl rtl/tmk_pkg.sv tmk_lbuf_ring_proof.sv --top tmk_lbuf_ring_proof -G Banks=8 -G Reach=3 -G RowPad=0 -G FramePad=3 -G Height=9 -G Width=2 -G MaxPeriod=8 -G FrameCycles=48 -G CoverFrames=1 -G Watch=1
agg_cover: read_slang -DSYNTHESIS -DFORMAL -DCOVER_RUN -y rtl rtl/tmk_pkg.sv tmk_lbuf_ring_proof.sv --top tmk_lbuf_ring_proof -G Banks=8 -G Reach=3 -G RowPad=0 -G FramePad=3 -G Height=9 -G Width=2 -G MaxPeriod=8 -G FrameCycles=48 -G CoverFrames=1 -G Watch=1
agg_bound: read_slang -DSYNTHESIS -DFORMAL -y rtl rtl/tmk_pkg.sv tmk_lbuf_ring_proof.sv --top tmk_lbuf_ring_proof -G Banks=32 -G Reach=15 -G RowPad=0 -G FramePad=15 -G Height=33 -G Width=2 -G FrameCycles=180 -G CoverFrames=1 -G Watch=1
prep -top tmk_lbuf_ring_proof
agg_prove: select -assert-count 1 t:$check */frame_bound %i
agg_prove: chformal -assert -remove */frame_bound
agg_bound: select -assert-count 1 t:$check */frame_bound %i
agg_bound: chformal -assert -remove t:$check */frame_bound %d
memory_map
opt -fast

[files]
rtl ../../rtl
tmk_lbuf_ring_proof.sv
