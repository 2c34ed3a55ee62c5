# Temuka-SDE

Temuka-SDE is a stereo depth engine IP in SystemVerilog. It reads a left and a
right 1280x800 YUV 4:2:0 frame over AXI4, rectifies both through a mesh per
camera, matches them with census costs aggregated under adaptive colour weights
over a 31-pixel window in two passes, and writes an 8.4 fixed-point disparity
plane (128 levels, placed anywhere in a range of 256 by a search offset) and an
8-bit confidence plane back over AXI4. Software
programs it through APB4 registers. The engine evaluates 16 disparities a cycle,
so a pixel at 128 levels takes 8 cycles, aimed at 400 MHz on ASAP7.

Release 1.0 (`ID` 0x544D4B10) is the tree of 7ac69c5, and its [release
notes](doc/release_notes.rst) list the configurations tested, the results
against the limits and the known issues. It is a release candidate, because
the layout check of `make pnr` is not met for one part of the block:
`tmk_lbuf`, which misses hold at the fast corner by 85.5 ps after five
attempts (see the known issues). Every other unit, lane and part of 1.0 passes.
The logic that was written in the top modules of `tmk_vagg`, `tmk_hagg`,
`tmk_sel`, `tmk_tcache` and `tmk_top` lies in modules of its own, and each of
these units only instantiates and wires. On the tree of 1.0,
`make formal-refactor` proves each of them, and `tmk_regs`, equivalent to its
version at 6d48f11.

This tree adds semi-global matching over four paths as a selectable mode (SGM
mode, version 1.1). The mode is built, tested against the model and closed in
coverage, mutants, proofs and synthesis, but its three upper path units miss
the layout check of `make pnr`, because their detailed routing has not finished
within the memory and time of the build machine (see the known issues).

It also adds a programmable search offset (version 1.2, `ID` 0x544D4B12):
`SEARCH_OFFSET` moves the window of up to 128 evaluated disparities anywhere
in a range of 256, and the disparity plane widens to 8.4 fixed point. With the
offset at 0 every output is that of version 1.1. The offset is specified,
modelled, built and tested against the model, but its closure is not complete
(see the known issues).

```
          APB4                                     AXI4 AR/R                AXI4 AW/W/B
            |                                          |                         ^
        tmk_regs --- shadow config, start, abort ---> tmk_rd                     |
                                                  /     |      \                 |
                                      tmk_mesh <-'      |       `-> line fills   |
                                   samples |            v            v           |
                                           +--> tmk_tcache L    tmk_tcache R     |
                                                       \            /            |
                                                        tmk_remap                |
                                                           | rectified pixels    |
                              census ring  tmk_lbuf  aggregation ring            |
                                        \     ^  |                               |
                                         tmk_cwgt (census, weights)              |
                                               | column packets                  |
              tmk_vagg -> tmk_hagg -> tmk_sgm -> tmk_sel -> tmk_post ------------+
```

The specification is [doc/interface.rst](doc/interface.rst): ports, registers,
memory formats and the algorithm to the bit. [doc/design.rst](doc/design.rst)
describes the streams between the units, [doc/design_review.rst](doc/design_review.rst)
the review of the plan and of the RTL, [doc/test_plan.rst](doc/test_plan.rst)
the tests, and [doc/integration.rst](doc/integration.rst) what an integrator needs
to place the block. Software sees the block through
[sw/tmk_regs.h](sw/tmk_regs.h).

## Features

Every unit is built at its final microarchitecture and runs in
`tmk_top`, and every top-level test compares every output pixel with the
fixed-point reference model in `dv/model`.

- Rectification of both cameras through a mesh of 16x16-pixel nodes at 1/64
  pixel, bilinear luma and chroma, tap clamping, and the replicate or invalid
  outside policy.
- Two non-blocking set-associative tile caches on SRAM macros with hit under
  miss, fed by a mesh fetcher that prefetches, and an AXI4 read manager with 16
  IDs, reordering and interleaving.
- Census with a programmable list of up to 24 points in 7x7, colour weights
  from a programmable table of powers of two with a distance shift, and
  two-pass aggregation over 31x31 with 16 disparities a cycle. The horizontal
  window is a column-cyclic buffer, in which a new column is written in place
  and the weight codes rotate instead of the data.
- Winner-takes-all with lowest-index ties, a uniqueness ratio under which a
  tie of the two best costs fails, a programmable floor on their gap per unit
  of total weight (the margin test), parabola refinement to 1/16 pixel,
  confidence, a right view on weight-normalized costs,
  the left-right check, and the invalid-aware 3x3 median.
- The AXI4 write manager for both planes, rows at any 64-byte stride, bursts
  that never cross a row end or 4 KB, and W beats that never come before their
  burst's AWVALID.
- Shadowed configuration with a pending START, two acknowledged frame records,
  configuration checks, abort, AXI error handling and per-frame counters.
- SGM mode, chosen per frame by `SGM_CTRL`: the census cost of the pixel alone
  aggregated along four paths (from the left, upper left, above and upper
  right) with the penalties P1 and P2, in the new unit `tmk_sgm`. Its three
  upper paths keep the row above in path memories on SRAM macros with fixed
  read and write slots and a prefetch queue, and the left path closes its loop
  through an exact decomposition of the path minimum, so the mode keeps one
  group a cycle at 128 levels. In ASW mode `tmk_sgm` passes the aggregated
  costs through.
- A search offset, chosen per frame by `SEARCH_OFFSET`: the candidates of a
  pixel are `o + k` for `k` below `NDISP`, up to disparity 255. The right codes
  pass through a delay of `o` column steps on three SRAM macros in `tmk_vagg`
  (bypassed at 0), the right invalid flag through a delay of its own in
  `tmk_cwgt`, and `tmk_sel` and `tmk_post` work on whole disparities, so the
  rate stays one group a cycle at 128 levels at every offset.
- Skid buffers between the units (`tmk_top_read_skid` and
  `tmk_top_packet_skid`) and a registered abort keep every combinational path
  from an input to an output inside one unit.

The default census pattern has six points at (DX, DY) = (-2, -3), (2, -3),
(-3, 0), (3, 0), (-2, 3) and (2, 3). The default weight table gives 64 at
distance 0, 32 at 1 to 4, 16 at 5 to 9, 8 at 10 to 14, 4 at 15 to 19, 2 at 20 to
24 and 1 at 25 to 29, with a distance shift of 1.

## Build and test

The test command is

```
make ci
```

which `.ci/run` calls after installing what it needs. It runs `lint`, `elab`,
`formal`, `test`, `coverage` and `mutants` side by side and fails if any of
them fails. Each target also runs alone. The [test plan](doc/test_plan.rst)
says what each one checks (section "CI and sign-off targets"), and the
[integration guide](doc/integration.rst) how `make synth` and `make pnr` run
(section "Synthesis and layout"). These targets run outside CI:

| Target | What it runs |
|---|---|
| `make full-frame`, `make full-frame-sgm`, `make full-frame-offset` | One 1280x800 frame, in ASW mode, in SGM mode, or at search offset 128 on a scene with disparities from 128 to 255 |
| `make model-accuracy`, `make model-tuning` | Accuracy and the `UNIQUENESS` sweep on the reference models |
| `make model-accuracy-offset` | Accuracy of the reference models at search offset 128 on the scenes rendered 128 levels further |
| `make model-accuracy-sgm`, `make model-tuning-sgm` | Accuracy of SGM mode and the sweep of its penalties on the fixed-point model |
| `make synth`, `make synth UNIT=<module>` | Synthesis and timing of the whole design or of one unit at the parameters of its instance |
| `make pnr PNR_UNIT=<module>` | Layout of one unit in the OpenROAD flow on ASAP7 |
| `make netlist-x`, `make netlist-test` | The netlist of `make synth` leaving reset from an unknown state in Icarus, and in top-level tests |
| `make formal-refactor`, `make formal-asw` | Equivalence of the split units of 1.0 with their versions before the split, and of this tree's `tmk_vagg`, `tmk_hagg`, `tmk_sel` and caches in ASW mode with 1.0 (both read older trees from git) |

Tools: Verilator 5.052, Yosys 0.69 with read_slang, slang, SymbiYosys, Verible,
OpenROAD with the ASAP7 platform of OpenROAD-flow-scripts, g++ and Python 3.
Large inputs are rendered at run time by the harness.

## Results

Every figure below was measured by the make target named in its row. The
rows of release 1.0 (ASW mode) come from trees whose RTL is that of 1.0: the
rows of `make test`, `make coverage`, `make formal` and `make mutants` from the
`.ci/run` of 3fa1c14 described below, `make full-frame` from a clone of
7d2d50a, and `make synth`, `make netlist-x` and `make netlist-test` from a
clone of be8f5de. SGM mode changed the RTL after them (`tmk_sgm` is new,
`tmk_vagg_issue`, `tmk_hagg_slot`, `tmk_regs` and `tmk_top` gained the mode),
and the rows marked "SGM" come from this tree, as their Target column says.
The rows of `make model-accuracy`, `make model-tuning` and
`make synth UNIT=<module>` come from earlier runs that were not repeated. The
ASW model and its targets have not changed since the first two ran, and the
third kind compares two versions of a module by design. The two throughput
strips of each mode run with the left-right check, the median and the
uniqueness test off (the frames at the reset settings show the whole-frame rate
with them on).

| Figure | Result | Limit | Target |
|---|---|---|---|
| Steady-state cycles per output pixel, 128 levels, identity mesh, 100-cycle latency, 25% ready stalls, read data reordered and interleaved across IDs (rows 16 to 63 of 1280x96) | 7.97 | 8.5 | `make test` (`path_throughput_identity`) |
| The same with a mesh moving sources up to 40 rows | 7.97 | 10 | `make test` (`mesh_throughput_vertical`) |
| Interleaving under the two strips: R beats interleaved across IDs, and bursts completed ahead of an older one | 2,282 and 288 of 5,081 bursts, and 2,865 and 332 of 7,138 bursts | at least one interleaved beat per 16 bursts, and one burst ahead of an older one | `make test` (the two strips) |
| Whole-frame cycles per pixel, 1280x96, and latency from START to the first W beat | 8.57, 77,702 cycles | none | `make test` (`path_throughput_identity`) |
| One 1280x800 frame at 128 levels at the reset settings, radial meshes on both cameras, random memory latency of 1 to 160 cycles with READY drops: pixels differing from the model, cycles from reset to the end of the test, cycles per pixel, frame rate at 400 MHz | 0 of 1,024,000 (114,119 invalid in the model at `UNIQUENESS` 0x0010), 8,268,374 cycles, 8.07, 48.4 frames per second | 0 pixels, 30 frames per second | `make full-frame` |
| Bit-exactness against the fixed-point model | 0 mismatching pixels in every compared frame of the list | 0 | `make test` |
| Refined pixels more than 1/16 pixel off a double-precision parabola | 0 of 7,357 (largest error 0.031 pixel) | 0 | `make test` (`refine_parabola`) |
| Accuracy, 320x240, 64 levels, accuracy scene set pooled, reset settings (`UNIQUENESS` 0x0010): valid non-occluded pixels more than one level off | 5.26% (slanted 0.42%, steps 0.46%, periodic 14.22%, flat 5.93%); double model 5.40% (0.45%, 0.50%, 14.49%, 6.16%) | 6%; double model + 1 point | `make test` (`accuracy_320x240_d64`) |
| Same scenes, non-occluded pixels marked invalid | 21.52% (1.62%, 1.43%, 64.41%, 18.79%); double model 21.50% (1.53%, 1.33%, 64.81%, 18.49%) | double model + 1 point | `make test` (`accuracy_320x240_d64`) |
| Same scenes, strict rate (invalid or more than one level off) | 26.78% (2.04%, 1.88%, 78.63%, 24.71%); double model 26.91% (1.99%, 1.83%, 79.31%, 24.65%) | none | `make test` (`accuracy_320x240_d64`) |
| The same three rates of the fixed-point model, equal to the block's on every pixel | 5.26%, 21.52%, 26.78%; double model 5.40%, 21.50%, 26.91% | as above | `make model-accuracy` (earlier tree) |
| Reset value of `UNIQUENESS` on the tuning scene set (eight scenes of each kind in eight groups, none shared with the accuracy set): lowest pooled invalid share among the settings whose bad rate meets 6% in every group | ratio 16, floor 0: worst group 5.87% bad, pooled 4.62% bad, 18.63% invalid, 23.25% strict (double model 4.69%, 18.42%, 23.10%); 48 of the 60 settings of the grid qualify | 6% | `make model-tuning` (earlier tree) |
| Line and branch coverage per unit | 100% of lines and of branches in every unit (1,557 lines and 860 branches, nine points excluded with reasons); the functions of `tmk_pkg`, counted on their own, 23 of 23 lines and 5 of 5 branches | 90% | `make coverage` |
| SGM: line and branch coverage per unit, this tree | 100% of lines and of branches in every unit, `tmk_sgm` 268 of 268 lines and 177 of 177 branches (1,899 lines and 1,085 branches in all) | 90% | `make coverage` (SGM, the `.ci/run` of e07d52a below) |
| SGM: functional cover bins of the test plan, this tree | 46 of 46 reached, the 12 of SGM mode among them | every bin | `make coverage` (SGM, the `.ci/run` of e07d52a below) |
| Functional cover bins of the test plan | 34 of 34 reached | every bin | `make coverage` |
| Proofs | 23 targets, all unbounded: the read tracker at sixteen IDs; the line-buffer ring at 3x5 pixels on 4 banks, at 2x9 pixels on 8 banks with reach 3, and in the aggregation ring's shape (row pad 0, frame pad equal to the reach) at 2x9 pixels on 8 banks with reach 3 and any pixel period from 2 to 8, with its frame bound at the aggregation ring's own 32 banks and reach 15; nine mutants proved equivalent (eight by eqy, one by a SymbiYosys miter, m024 at a reduced size); the frame-end fault of `tmk_post_write` proved equivalent by a SymbiYosys miter | every property proved | `make formal` |
| Mutant table of deliberate test bugs | 70 rows: 55 killed, 9 proved equivalent, 0 waived, 6 removed (lines gone), m073 to m084 over SGM mode among them | every run row killed or proved, at most 2 waived | `make mutants`, `make formal` (the `.ci/run` of e07d52a below) |
| Whole design after synthesis, shipping configuration | 1,449,516 cells in all and 544,521 distinct (each part module counted once, the sixteen lanes of each pass being one module), 457,219 um2 with the RAM macros (before buffering); 585 s with two runs at a time beside three layouts, peak 5.3 GB | none | `make synth` (be8f5de) |
| Whole-design setup and reset-recovery slack at the slow corner, 2,500 ps, parts buffered, no placement | +967.8 ps worst (inside `tmk_vagg`, from the column counter to a lane's cost register), +1,103.9 ps worst between units (shadow configuration of `tmk_regs` into `tmk_post`), 0 endpoints failing | 0 | `make synth` (be8f5de) |
| Combinational paths from an input to an output through more than one unit | 0 (2,301 listed before the skid buffers, a path listed once for each unit it passes) | 0 | `make synth` (be8f5de) |
| Synthesized netlist started from an unknown state in Icarus, reset held for 16 cycles with idle inputs, then 200 cycles, the outputs of the three aggregation-lane modules driven unknown | 8 of 8 control outputs (PREADY, PSLVERR, every AXI valid and ready, irq) known at all 217 samples, and valid, ready and irq low in reset; iverilog 1 min 27 s and 3.33 GB, vvp 26 s and 0.99 GB | every control output known | `make netlist-x` (be8f5de) |
| `path_16x16_d16` on the whole synthesized netlist | pass, 0 of 256 pixels differing from the model, run 8.3 s | pass | `make netlist-test` (be8f5de) |
| SGM: steady-state cycles per output pixel, 128 levels, identity mesh, the memory of the ASW strip | 7.97 (P1 2, P2 8) | 8.5 | `make test` (`sgm_throughput_identity`, SGM) |
| SGM: the same with a mesh moving sources up to 40 rows | 7.97 (P1 2, P2 8) | 10 | `make test` (`sgm_throughput_vertical`, SGM) |
| SGM: one 1280x800 frame at 128 levels, `SGM_CTRL` 0x00020001 (P1 0, P2 2), every other register at reset, radial meshes, random memory latency: pixels differing from the model, cycles from START to the end of the frame, cycles per pixel, frame rate at 400 MHz | 0 of 1,024,000 (254,110 invalid in the model), 8,267,591 cycles, 8.07, 48.4 frames per second | 0 pixels, 30 frames per second | `make full-frame-sgm` (b813ccc, whose RTL differs from this tree's only in assertions) |
| SGM: bit-exactness against the fixed-point model in the 52 SGM rows of the list, in `unit-sgm` and in the SGM frames of `unit-sel` | 0 mismatching pixels and 0 mismatching groups | 0 | `make test` (SGM, the `.ci/run` of e07d52a below) |
| SGM: accuracy, 320x240, 64 levels, accuracy scene set, `SGM_CTRL.MODE` 1 and every other register at reset, fixed-point model: valid non-occluded pixels more than one level off, and non-occluded pixels invalid | 4.85% bad (slanted 0.99%, steps 1.13%, periodic 16.01%, flat 1.40%), 27.93% invalid (13.22%, 14.70%, 49.46%, 34.17%) | 6% bad | `make model-accuracy-sgm` |
| SGM: reset values of P1 and P2 on the tuning scene set by the rule of the test plan (section "SGM penalties"), 70 pairs | no pair meets 6% in every group; the lowest worst group is P1 0, P2 2 with 6.59% (pooled 4.63% bad, 26.96% invalid) | 6% in every group | `make model-tuning-sgm` |
| SGM: whole design after synthesis, shipping configuration | 1,536,590 cells and 631,595 distinct, 640,170.8 um2 with the RAM macros; `tmk_sgm` 87,229 cells and 182,934.8 um2 with its 75 macros; 800 s with two jobs beside four layouts, peak 5.7 GB | none | `make synth` (74a0292) |
| SGM: whole-design setup slack at the slow corner, 2,500 ps, no placement | +967.8 ps worst (inside `tmk_vagg`), +1,094.0 ps worst between units, +1,208.9 ps worst on a path into `tmk_sgm` (shadow configuration through `tmk_sel` to the output FIFO) and +1,287.5 ps inside it, 0 endpoints failing; 0 combinational paths from an input to an output through more than one unit | 0 | `make synth` (74a0292) |
| SGM: synthesized netlist started from an unknown state in Icarus, as in the row of 1.0 | 8 of 8 control outputs known at all 217 samples, and valid, ready and irq low in reset; iverilog 2 min 29 s and 3.98 GB, vvp 31 s and 1.19 GB | every control output known | `make netlist-x` (74a0292) |
| SGM: `path_16x16_d16` and `sgm_16x16_d16` (P1 2, P2 8) on the whole synthesized netlist | both pass, 0 of 256 pixels differing from the model in each, runs 13 s and 20 s; `sgm_16x16_d128_random` and `sgm_penalty_ends` named in `GLS_TESTS` also pass | pass | `make netlist-test` (netlist of 74a0292, harness of 296b610) |
| SGM: path-memory access order of the three upper paths | 7 more targets of `make formal` (30 in all, every one passing): three unbounded proofs at 2 columns, 3 rows and 32 levels, three cover searches over 63 steps and a Verilator run of the same checks up to 4 columns and 128 levels; path 2 with two words a column at 48 levels proved outside `make formal` | every property proved | `make formal` (SGM, the `.ci/run` of e07d52a below), `make formal-sgm-above-words-prove` |
| SGM: ASW mode of this tree against release 1.0 | `tmk_vagg`, `tmk_hagg`, `tmk_sel` and both tile caches with the SGM fields at 0 proved equivalent to their versions at 7ac69c5, the split units of 1.0 (read at 7ac69c5) to 6d48f11, and the split `tmk_sgm` to 379369f, in 20 min 37 s | every proof passes | `make formal-asw`, `make formal-refactor` (b964797) |
| Offset: steady-state cycles per output pixel, 128 levels at `SEARCH_OFFSET` 128, scenes with disparities from 128 to 255, identity mesh, the memory of the ASW strip | 7.971, whole frame 8.567 | 8.5 | `make test` (`offset_throughput_identity`, 0da88c1) |
| Offset: the same with a mesh moving sources up to 40 rows | 7.971, whole frame 8.568 | 10 | `make test` (`offset_throughput_vertical`, 0da88c1) |
| Offset: bit-exactness against the fixed-point model in the 31 offset rows of the list (offsets 0 to 240, W at or below the offset, the band of right columns outside the source with the left-right check and the median, gray frames, SGM mode, offset changes with a pending START, abort and reset at offset 128, configuration check 12), and in the offset frames of `unit-agg`, `unit-sel`, `unit-post` and `unit-lbuf` | 0 mismatching pixels, groups and results; every pixel with `x < o` invalid with confidence 0 | 0 | `make test` (0da88c1) |
| Offset: one 1280x800 frame at 128 levels at `SEARCH_OFFSET` 128, a scene with disparities from 128 to 255, every other register at reset, radial meshes, random memory latency: pixels differing from the model, cycles from START to the last B response, cycles per pixel, frame rate at 400 MHz | 0 of 1,024,000 (207,337 invalid in the model, the 102,400 pixels with `x < 128` among them, each with confidence 0), 8,267,626 cycles, 8.07, 48.4 frames per second | 0 pixels, 30 frames per second | `make full-frame-offset` (harness built at 0da88c1) |
| Offset: accuracy, 320x240, 64 levels, the accuracy scene set rendered with every disparity 128 levels larger, at `SEARCH_OFFSET` 128 and every other register at reset: valid non-occluded pixels more than one level off, non-occluded pixels invalid, strict rate (156,298 non-occluded pixels against 275,217 at offset 0) | block and fixed-point model 4.64% bad, 24.89% invalid, 29.54% strict; double model 4.53%, 25.19%, 29.73% | 6% bad, set by the specification at offset 0 and reported here beside it | `make test` (`offset_accuracy_o128`, 0da88c1), `make model-accuracy-offset` |
| Offset: relation test of the model, the right view shifted by s columns and run at o = s against the unshifted scene at 0, s = 1, 16, 17, 64 and 128, both modes | 0 differing pixels in the pixels whose support lies inside the frame in both runs (1,952 to 7,168 pixels a frame) | 0 | `make test` (model tests) |
| Offset: right-column delay of `tmk_vagg` at 8 entries of 4 bits, every offset from 0 to 7 | every step gets the codes taken o steps before it since the last flush, unbounded (abc pdr, 13 s); covers at o = 1 and 7 within 24 steps; the same checks in Verilator at 8 and at 256 entries of 744 bits | every property proved | `make formal` (`formal-vagg-prove`, `-cover`, `-sim`) |
| Offset: whole design after synthesis, shipping configuration | 1,548,732 cells and 640,722 distinct, 649,685.3 um2 with the RAM macros; 1,639 s with four jobs beside other builds, timing peak 5.8 GB | none | `make synth` (78682b7) |
| Offset: whole-design setup slack at the slow corner, 2,500 ps, no placement | +1,010.7 ps worst (shadow configuration of `tmk_regs` into `tmk_post`), +1,062.2 ps worst inside `tmk_vagg`, 0 endpoints failing; 0 combinational paths from an input to an output through more than one unit | 0 | `make synth` (78682b7) |
| Offset: line and branch coverage per unit, this tree | 100% of lines and of branches in every unit (1,942 lines and 1,122 branches, nine points excluded with reasons), the two 1280x96 strips at offset 128 left out with the four others | 90% | `make coverage` (e18d68a, the read-limit rows then failing before they were placed again) |
| Offset: functional cover bins of the test plan, this tree | 56 of 56 reached, 10 of them of the search offset (the delay bypassed and in use, a pixel without a candidate in `tmk_sel` and `tmk_post`, the right results beyond W - o in both, a right flag from the delay, offset 0 and nonzero, and o + NDISP = 256) | every bin | `make coverage` |
| Offset: proofs of this tree | 33 targets of `make formal`, every one passing: the 30 above and the right-column delay (prove, cover, Verilator run); m014's miter takes the window size and the offset as free inputs | every property proved | `make formal` |
| Offset: mutant table | 83 rows: 66 killed, 9 proved equivalent, 1 waived (m092), 7 removed; m085 on the forced SGM weight and m086 to m097 over the offset change new, and the rows moved by the change run again (24 of the 26 new and moved rows killed, in 1,843 s) | every run row killed or proved, at most 2 waived | `make mutants` (run of the new and moved rows on fbface4's table) |
| `tmk_hagg_lane` before and after the column-cyclic window | 24,839 and 24,918 cells, 3,766 and 3,792 um2 | none | `make synth UNIT=tmk_hagg_lane` (earlier tree) |
| `tmk_hagg` before and after (total-weight lane sized for one group) | 437,796 and 426,104 cells, 66,600 and 65,128 um2 | none | `make synth UNIT=tmk_hagg` (earlier tree) |
| `tmk_post_write`, the write manager of `tmk_post`, slow corner at 2,500 ps, no placement | 765 cells, 101.2 um2, worst setup slack +1,292.5 ps (`frame_start_i` to `burst_take_o`) | none | `make synth UNIT=tmk_post_write` (earlier tree) |
| Weight generator of `tmk_cwgt` as one module (`tmk_cwgt_weight`, at 94281d2), then split into its vertical and horizontal parts | 56,248 cells and 7,657 um2 as one module, then 33,282 cells and 4,833 um2 (`tmk_cwgt_vweight`) and 22,337 cells and 2,800 um2 (`tmk_cwgt_hweight`), and with their shared functions in `tmk_pkg` 33,215 cells (+1,402.3 ps) and 22,282 cells (+1,427.0 ps) | none | `make synth UNIT=<module>` (earlier tree) |

`.ci/run` on a clean clone of cdf6316, the tree whose layout configuration
reads each unit's parameters from the RTL, with an empty HOME passed every
stage in 2,042 s (elab, lint, formal, test, coverage and mutants ended 157 s,
552 s, 669 s, 1,826 s, 1,967 s and 2,042 s after its start, lint with
`make pnr-params`), with 186 top-level tests passing.
`.ci/run` on a clean clone of 2f80881, the tree with the search offset
before its last document and layout-configuration changes, with an empty HOME
passed every stage in 2,478 s, beside a layout and a full-frame run that kept
the machine's load near 20 (formal ended after 1,231 s and the top-level tests
took 2,336 s). `.ci/run` on a clean clone of e07d52a (the RTL of SGM mode,
before the last document changes) with an empty HOME passed every stage in 1,306 s (lint,
elab, formal, mutants, test and coverage ended 104 s, 124 s, 650 s, 1,206 s,
1,236 s and 1,306 s after its start), with 159 top-level tests passing in the
coverage build. The landing CI of d2e3233, the previous tree with SGM mode,
passed in 1,125 s. The landing CI of 7ac69c5, the tree of release 1.0, passed every stage
of `.ci/run` in 873 s. The release rows of `make test`, `make coverage`,
`make formal` and `make mutants` come from the run of 3fa1c14.

### Layout

The whole block, about 1.54 million cells after synthesis, is far above what
one layout run holds, so it is laid out unit by unit from one configuration and
one SDC (`syn/pnr/config.mk` and `syn/pnr/constraint.sdc`, 2,500 ps), by lane
for `tmk_vagg` and `tmk_hagg` and by part for `tmk_sel`, `tmk_cwgt`, `tmk_post`
and `tmk_tcache`. Each row is one run of `make pnr PNR_UNIT=<unit>` at the
shipping configuration. A unit passes when every net is routed with 0 router
DRC violations and no setup or hold slack is negative at the slow corner (WC)
or the fast corner (BC). Cells and area count logic cells and macros without
fill, tap and decap cells. The routing and the clock tree between units have
no layout.

| Unit | Cells | Area (um2) | Utilization | Setup WNS, WC (ps) | Hold WNS, BC (ps) | DRC | Result | RTL |
|---|---|---|---|---|---|---|---|---|
| `tmk_regs` | 20,322 | 2,797 | 44.3% | +560.1 | +30.2 | 0 | pass | 74a0292, RTL changed since by the search offset, not laid out again |
| `tmk_rd` | 3,842 | 514 | 44.7% | +1,261.0 | +36.9 | 0 | pass | 1afcc80, unit RTL unchanged since |
| `tmk_mesh` | 28,285 | 5,531 | 40.9% | +810.0 | +2.2 | 0 | pass | 591bf05, unit RTL unchanged since |
| `tmk_remap` | 12,966 | 1,715 | 40.4% | +997.2 | +33.7 | 0 | pass | 591bf05, unit RTL unchanged since |
| `tmk_tcache_tag` (left cache) | 38,099 | 5,164 | 41.7% | +516.3 | +38.7 | 0 | pass | e58f2aa, unit RTL unchanged since |
| `tmk_tcache_data` (left cache, with its 16 macros) | 13,694 | 7,542 | 40.9% | +699.9 | +17.4 | 0 | pass | be8f5de |
| `tmk_tcache_miss` (left cache) | 5,029 | 693 | 41.6% | +583.2 | +40.3 | 0 | pass | be8f5de |
| `tmk_vagg_issue` (packet register, group issue, stage registers and column weight sum of `tmk_vagg`) | 7,199 | 1,141 | 35.8% | +910.4 | +26.4 | 0 | pass | 74a0292, RTL changed since by the search offset, not laid out again |
| `tmk_vagg_out` (rotation to disparity order and output FIFO of `tmk_vagg`) | 13,630 | 2,021 | 40.9% | +808.3 | +35.1 | 0 | pass | 96b89e2 |
| `tmk_hagg_slot` (input register, window slot control and weight ordering of `tmk_hagg`) | 4,944 | 583 | 42.4% | +971.6 | +47.0 | 0 | pass | 74a0292 |
| `tmk_hagg_out` (stage registers and output FIFO of `tmk_hagg`) | 17,492 | 2,605 | 42.1% | +983.9 | +24.8 | 0 | pass | 6f722b6 |
| `tmk_sel_head` (input register and candidate masks of `tmk_sel`) | 3,938 | 470 | 25.7% | +896.8 | +34.6 | 0 | pass | 795b5e4, RTL changed since by the search offset, not laid out again |
| `tmk_sel_best` (merge loop stage of `tmk_sel`) | 3,456 | 443 | 42.1% | +1,004.0 | +35.4 | 0 | pass | 795b5e4 |
| `tmk_sel_output` (left result FIFO, left credit count and output gating of `tmk_sel`) | 4,844 | 687 | 40.2% | +1,201.5 | +45.6 | 0 | pass | 795b5e4 |
| `tmk_top_read_skid` (read request skids and line-count strobes of `tmk_top`) | 1,459 | 204 | 45.5% | +1,410.4 | +40.6 | 0 | pass | 795b5e4 |
| `tmk_top_packet_skid` (column packet skid and frame flush of `tmk_top`) | 17,920 | 2,572 | 22.7% | +1,023.9 | +40.6 | 0 | pass | be8f5de |
| `tmk_tcache_fifo` (frame flush and sample FIFOs of the left tile cache) | 19,843 | 2,893 | 40.5% | +838.7 | +44.4 | 0 | pass | be8f5de |
| `tmk_lbuf` (with its 104 macros), first attempt | 53,353 after synthesis | 234,731 after synthesis | 60.5% | −400.6 after placement, no clock tree | not reached | not reached | fail (detailed placement, setup) | 6f751cb, RTL changed since |
| `tmk_lbuf` (with its 104 macros), second attempt | 53,353 after synthesis | 234,731 after synthesis | 60.5% | −400.6 after placement, no clock tree | not reached | not reached | fail (stopped in detailed placement, setup) | 39982b4, RTL changed since |
| `tmk_lbuf` (with its 104 macros), third attempt, registered columns and banks placed by hand | 61,369 after synthesis | 236,110 after synthesis | 51% | +90.2 after the clock tree, estimated wires | +20.0 after the clock tree | 15,883 after the first routing iteration, 3,265 at 80% of the second | fail (stopped in detailed routing) | 56664ba with the floorplan of 8bcf001, RTL changed since only in assertions |
| `tmk_lbuf` (with its 104 macros), fourth attempt, the third's global routing routed alone on the machine | 81,183 | 240,502 | 51.1% | +244.4 | −85.5 (367 endpoints) | 0 | fail (hold) | 56664ba with the floorplan of 8bcf001, RTL changed since only in assertions |
| `tmk_lbuf` (with its 104 macros), fifth attempt, hold margin of 150 ps at the clock tree | not reached | not reached | 51% | met at the clock tree (no setup violation found) | the repair reported −93.0 ps against its 150 ps target after 64 minutes, on 8,262 endpoints at first (worst −303.2) | not reached | fail (stopped in the hold repair of the clock tree for lack of time) | 6882437 |
| `tmk_cwgt_census` | 9,830 | 1,278 | 40.3% | +997.2 | +36.8 | 0 | pass | 591bf05, RTL changed since only in an assertion (43cfaf6) |
| `tmk_cwgt_vweight` | 37,041 | 5,307 | 41.8% | +727.7 | +30.4 | 0 | pass | b1975c0, RTL changed since only in an assertion (43cfaf6) |
| `tmk_cwgt_hweight` | 22,819 | 2,905 | 39.9% | +715.3 | +48.5 | 0 | pass | b1975c0, RTL changed since by the search offset, not laid out again |
| `tmk_vagg_lane` | 39,431 | 5,751 | 41.4% | +200.6 | +37.5 | 0 | pass | b1975c0, RTL changed since by the search offset, not laid out again |
| `tmk_hagg_lane` | 28,189 | 4,019 | 40.6% | +499.1 | +46.8 | 0 | pass | 591bf05, unit RTL unchanged since |
| `tmk_hagg_lane` with one group (total-weight lane of `tmk_hagg`) | 10,031 | 1,416 | 40.8% | +1,064.8 | +45.6 | 0 | pass | b1975c0, unit RTL unchanged since |
| `tmk_post_lr` (with `tmk_post_delay` and its macro) | 12,249 | 2,194 | 40.6% | +524.0 | +27.2 | 0 | pass | 5fb8fbc, RTL changed since by the search offset, not laid out again |
| `tmk_post_median` (with its 10 macros), first attempt | 6,837 | 4,589 | 40.5% | +1,041.6 | −7.2 | 0 | fail (hold) | 94281d2 |
| `tmk_post_median` (with its 10 macros), second attempt | 6,914 | 4,594 | 40.6% | +1,042.5 | +6.7 | 0 | pass | 85e7a84, unit RTL unchanged since |
| `tmk_post_plane` (disparity plane) | 23,455 | 3,339 | 41.0% | +653.6 | +39.2 | 0 | pass | 1ad3c99, unit RTL unchanged since |
| `tmk_post_write` | 1,465 | 150 | 53.3% | +1,197.5 | +44.4 | 0 | pass | ea7328a, unit RTL unchanged since |
| `tmk_sel_tree` | 16,855 | 2,568 | 41.2% | +1,100.7 | +32.6 | 0 | pass | f42c9d0 |
| `tmk_sel_norm` | 39,695 | 5,408 | 40.5% | +497.1 | +24.8 | 0 | pass | 591bf05, unit RTL unchanged since |
| `tmk_sel_ring` | 31,207 | 4,545 | 40.3% | +426.1 | +45.2 | 0 | pass | 591bf05, RTL changed since by the search offset, not laid out again |
| `tmk_sel_finish` | 9,484 | 1,539 | 41.9% | +1,112.6 | +26.8 | 0 | pass | 1afcc80, RTL changed since by the search offset, not laid out again |
| `tmk_sgm_left` (left path of `tmk_sgm`) | 12,916 | 2,087 | 41.3% | +339.2 | +26.3 | 0 | pass | 379369f, RTL changed since only in an assertion |
| `tmk_sgm_in` (input register, cost extraction and group take of `tmk_sgm`) | 600 | 82 | 37.1% | +1,327.6 | +44.2 | 0 | pass | 74a0292 |
| `tmk_sgm_out` (ASW skid buffer, side fields, sum and output FIFO of `tmk_sgm`) | 18,166 | 2,609 | 42.5% | +809.1 | +28.5 | 0 | pass | ae5ed60, RTL changed since only in an assertion |
| `tmk_sgm_path1` (upper-left path of `tmk_sgm` with its 25 macros), first attempt | 30,034 after synthesis | not reached | 40% | +224.1 after the clock tree, estimated wires | repaired at the clock tree | not reached | fail (global routing ended with 60 overflowing edges) | aaf503d, unit RTL unchanged since |
| `tmk_sgm_path3` (upper-right path with its 25 macros), 4 um macro halo | not reached | 63,676 design area after the clock tree | 42% | +148.4 after the clock tree, estimated wires | −68.6 after the clock tree, estimated wires | 2,161 at 20% of the first iteration | fail (detailed routing killed for memory at 23.0 GB) | e994b5c |
| `tmk_sgm_path1`, 4 um macro halo | not reached | 63,309 design area after the clock tree | 41% | +615.7 after the clock tree, estimated wires | repaired at the clock tree | 0 at 10% of the first iteration | fail (detailed routing stopped at 14.4 GB) | fdc484e |
| `tmk_sgm_path2` (upper path with its 25 macros), 4 um macro halo | not reached | 62,458 design area after the clock tree | 41% | +604.5 after the clock tree, estimated wires | repaired at the clock tree | not reached | fail (detailed routing not run, see path 1) | fdc484e |

"Unit RTL unchanged since" means that the unit and every module it instantiates
have the same source files in this tree apart from the package, that the SDC is
the same, and that the flow configuration differs at most in the settings of
other units, in the hold margin and in reading each unit's parameters from its
instance in `tmk_top`, which gives every row the parameters of its run. "RTL
changed since only in an assertion" means that the change lies inside an
assertion block, which neither synthesis nor the layout reads. The RTL column names the commit of the clone that ran the
layout. The [integration guide](doc/integration.rst) gives the parts and
utilizations (section "Synthesis and layout"), the attempts of `tmk_lbuf` and why the older rows stand, with the
changes of the package and of the hold margin ("Layout runs"), and the
whole-block area sum ("Layout area"). The layout areas of the units, lanes
and parts, each counted as often as the RTL instantiates it, sum to
426,392.0 um2 without `tmk_lbuf`, and with the 240,501.5 um2 of its fourth
attempt, which misses hold, to 666,893.5 um2 for one instance and
2,667,574.0 um2 for four. The three upper paths of `tmk_sgm`, which have no
passing layout, are counted there by the outlines of their macros alone.

## Known issues

- The search offset is not closed in layout. Its new part `tmk_vagg_delay` (4,261 cells after synthesis with three 256x256 macros placed by hand, `syn/pnr/tmk_vagg_delay_macros.tcl`) has no passing layout yet: its first run met setup after the clock tree (+649.1 ps at WC on estimated wires) and was still in the second iteration of detailed routing, with 852 violations at 60%, when this tree was landed, and the parts it changed (`tmk_regs`, `tmk_cwgt_hweight`, `tmk_vagg_issue`, `tmk_vagg_lane`, `tmk_sel_head`, `tmk_sel_finish`, `tmk_sel_ring` and `tmk_post_lr`) were not laid out again, so their rows in the layout table describe their RTL before the offset, and the area sum and the four-instance figures do not yet include the delay (integration guide, section "Layout runs").
- `make formal-asw-tmk_sel` fails: with the offset at 0, `tmk_sel_finish` marks a pixel whose first key is masked invalid on its own and `tmk_sel_ring` ends its row drain at column W - 1, which match release 1.0 only under invariants of the stream that eqy cannot take, so this proof needs a SymbiYosys miter. `formal-asw-tmk_vagg` passes with the lanes cut behind shims of the 1.0 ports and a separate proof of the lane at `right_x = {0, xc}`, which does not cover the sign bit of `right_x`, and the proof of the right-column delay runs at 8 entries, the shipping 256 being checked only in Verilator (test plan, section "Formal proofs").
- The twelve mutant rows of the offset (m086 to m097) were drawn with one seed but one draw per changed unit, so the split by unit was chosen rather than drawn. m092 (the step count of `tmk_vagg_delay` starting at all ones after a flush) survives and is waived as equivalent by reasoning backed by the unbounded delay proof on the mutated file, and m089, m090, m094 and m097 are killed only by assertions of the design (test plan, section "Mutants").
- At 16 levels with a nonzero offset `tmk_vagg` takes a column step every two cycles, because the single-port delay needs a read and a write a step, and `tmk_sel` may hold its input at the end of narrow rows while it emits the invalid right results. Only 128 levels has a throughput target.
- The three upper paths of `tmk_sgm` (`tmk_sgm_path1` to `tmk_sgm_path3`, each with 25 macros) miss the layout check of `make pnr`. With the macro placer's floorplan, 14 of the 20 path macros of path 1 had their 523-pin edge 8 um from the next macro, and detailed routing grew by about 1 GB of memory for each percent of its first iteration (path 3 killed at 23.0 GB at 20%, path 1 stopped at 14.4 GB at 10%). With the macros placed by hand in column pairs with a 24 um channel on every pin edge (`syn/pnr/tmk_sgm_path_macros.tcl`), path 1 routes globally without overflow, meets setup after the clock tree (+476.0 ps at WC on estimated wires), and completes the first iteration of detailed routing at a peak of 19.2 GB with 17,583 violations, mostly on M2 among the cells of the channels. That run was stopped at the start of the second iteration to free the machine, so the whole detailed routing, alone on the machine, and paths 2 and 3 on the new floorplan remain to be run. `tmk_sgm_in`, `tmk_sgm_left` and `tmk_sgm_out` pass, and the whole-block area sum counts each path by its macro outlines only (integration guide, sections "Layout runs" and "Layout area").
- The penalties of SGM mode were chosen by the rule of the test plan, but no pair of the grid meets 6% in every group of the tuning scene set. The chosen pair, P1 0 and P2 2, has 6.59% in its worst group, lies in a corner of the grid and gives no smoothness penalty for a step of one level. On the accuracy scene set the fixed-point model meets the limit with 4.85%, with 27.93% of the non-occluded pixels invalid against 21.52% in ASW mode. That figure is the model's, and the accuracy scenes were not run through the block in SGM mode, whose SGM rows match the model on every pixel (test plan, section "SGM penalties").
- The flops of `tmk_sgm` are about 9.5 kbit in the three upper paths alone, against the 5 kbit of the plan, mostly the delay of each path's costs to the common latency of 8 cycles and path 1's held vector (design review, row 17).
- Below 8 groups a pixel in SGM mode takes about 6.9 cycles at 1 group, 7.9 at 2, 4 and 6, and 8.9 at 3, 5 and 7, because a path memory moves one word every two cycles. Only 128 levels has a throughput target.
- The SGM proofs run at 2 columns and 3 rows with the shipping depth of four words a column, because `tmk_sgm_path` elaborates only at 128 levels, and the proof of two words a column at 48 levels runs outside `make formal` (test plan, section "Formal proofs").
- The SGM rows of the list also passed 1,459 runs on fresh seeds with no mismatch or assertion, but two expectations of their rows hold only at the listed seeds: a write burst split at a 4 KB boundary under `--layout page` was missed on 11 of 50 seeds of `sgm_random_draw_302` (and on 3 of 12 of the ASW row `random_draw_103`), and a pixel failing the margin test alone on 4 of 20 seeds of `sgm_uniqueness_margin_d48` (test plan, section "SGM mode").
- Of the twelve SGM mutant rows, m075 and m080 are killed only by assertions of the design. m082 to m084, on the SGM selects of `tmk_vagg_issue` and `tmk_hagg_slot`, are killed in the first frame of `unit-agg`, which runs in ASW mode, so they show that the selects are in place. The value forced in SGM mode has its own row, m085 on `SgmCentreWeight` in `tmk_pkg`, which only SGM frames kill (`sgm_full_rate` of `unit-agg` and the top-level row `sgm_16x16_d16`), and the operators of the draw can only zero that constant, not move its centre row (test plan, section "Mutants"). The SGM frames of `unit-sel` also drive path sums that no census cost volume produces, beside realistic ones.

- `tmk_lbuf` misses the layout check after five attempts, and this release lists the miss. The best is the fourth (`make pnr PNR_UNIT=tmk_lbuf`), which routed every net with 0 DRC violations and met setup (+244.4 ps at WC), but missed hold at BC by 85.5 ps on 367 endpoints, because the routed clock tree reaches the column registers up to about 300 ps after the bank hold registers that feed them, and hold is repaired only at the clock tree, on estimated wires, with a 20 ps margin. The fifth, with a hold margin of 150 ps at the clock tree for this unit, was stopped in the clock-tree hold repair, which after 64 minutes still reported −93.0 ps against its target on the read hold registers of the aggregation banks while it went on inserting buffers without gain, so a margin alone does not close it. The whole-block area sum holds the fourth attempt's area (integration guide, sections "Layout runs" and "Layout area").
- Twenty passing layout rows ran on a tree before SGM mode. `make layout-carry` showed for each, on the tree of release 1.0, that the flow's synthesis gives the same netlist (17 rows) or one proved equivalent by Yosys (3 rows, whose configuration port moved by a field), and `make formal-refactor` proves the split units of 1.0 equivalent to 6d48f11 on that tree. SGM mode added its fields at the low end of the configuration struct, so on this tree the configuration bits of every unit that takes the struct sit 15 places higher, and `make layout-carry` was not run again. `make formal-refactor` now proves the splits on the tree of 1.0 (7ac69c5), and `make formal-asw` proves `tmk_vagg`, `tmk_hagg`, `tmk_sel` and both caches of this tree, with the SGM fields at 0, equivalent to 1.0. `tmk_top` and `tmk_regs` have no such proof, because they differ from 1.0 on purpose (integration guide, section "Layout runs", and test plan, section "Refactoring and layout carry").
- The whole-design timing of `make synth` runs without placement, because the block is far above what one layout run holds, so it has no wire load, no clock tree across units and no hold check, and it is the only end-to-end timing of combinational paths between the parts of one unit. Its search for paths through more than one unit stops at 2,000 paths for one pair of unit pins (integration guide, sections "Timing without placement" and "Layout runs").
- Some values that follow from the RTL are typed by hand where no check compares them with it: the macro placements and die sizes of `tmk_lbuf`, the SGM paths and `tmk_vagg_delay` (`syn/pnr/*_macros.tcl`, for their 104, 25 and 3 macros of today), the pin counts in the utilization comments of `syn/pnr/config.mk`, the shipping sizes named by some formal targets (the 256 x 744 delay of `formal/vagg`, the ring shapes of `formal/lbuf`, `MaxDisp` 128 of the SGM path proof and `Groups` 1 of `m041`), the two step constants of the tail-abort sweep of the harness, and the register header `sw/tmk_regs.h`, which lint checks at a few points against constants of its own but not against the RTL or the model. `make pnr-params` covers only the parameters that the layout flow and `make synth UNIT=<module>` give each unit. `unit-ram-syn` runs none of the RAM shapes of `tmk_top`, and none of its nine shapes maps to the 256x256 or 256x34 macro, so those branches of `syn/asap7/tmk_ram_sp.sv` run only in `make netlist-test`, which is outside CI.
- `make netlist-test` runs the netlist in Verilator, so it has no X propagation or timing, and `make netlist-x` leaves the aggregation lanes unknown and tries one idle input pattern, because Icarus needs about 6.5 kB for each of their million cells (test plan, section "Netlist runs").
- A frame start relies on an empty read path, because the read-request skids of `tmk_top` are emptied only by an abort, and this is checked in every top-level test but argued, not proved (test plan, section "Aborts with held reads").
- The line-buffer ring is proved at small sizes only, because larger proofs did not converge. At the aggregation ring's own 32 banks and reach 15 only the frame bound at pixel period 2 is proved, its other properties at 8 banks and reach 3 in the same shape, and wider frames and the bank rotation of `tmk_lbuf` are checked only in simulation. The cover searches are bounded, and the read-tracker proof assumes that the clients and the memory keep their rules and leaves out the arbitration order between clients (test plan, section "Formal proofs").
- Of the nine mutants proved equivalent, m024 is proved only at a 2 KB cache, because the shipping 16 KB took 540 s in `make formal-equiv-m024`, m027 and m040 only for the synthesized design, because only assertions read their logic, and m041 only at the shipping parameters. m065 is killed only by the configuration assertion of `tmk_hagg_slot` (test plan, sections "Formal proofs" and "Mutants").
- The five mutant rows of `tmk_regs` (m058 to m062) come from a seed picked among 58 to 300 for the spread of its lines over the unit's behaviour, before any row ran, so they are a chosen draw rather than one drawn once as the requirements ask (test plan, section "Mutants").
- Two of the six lines of `tmk_pkg` that the mutant draw offers have no row (the 4 KB comparison of the burst length and the weight code past the end of the table), because the draw of four package rows (m069 to m072) did not land on them (test plan, section "Mutants").
- `make coverage` excludes nine points, each with its reason in `dv/coverage/exclusions.txt`, and leaves out the two throughput strips to keep the stage near ten minutes (test plan, section "Line and branch coverage").
- `make lint` waives unused signals and parameters, the reset read by assertions, the ports of the macro stubs and identity casts in parameterized code, each waiver with its reason beside it (test plan, section "CI and sign-off targets").
- The two throughput strips run with the left-right check, the median and the uniqueness test off, as every basic-path test does, so the rate at the reset settings is measured only over a whole frame by `make full-frame` (test plan, section "Targets").
- At 32 levels or fewer the engine runs slightly slower than one pixel per period, because the census ring reads a column every two cycles with two-cycle pad steps and `tmk_sel` and `tmk_post` also pace it there. Only 128 levels has a throughput target (design document, section "Pixel period", and design review, section "Line-buffer column registers").
- `REC_MISS_LEFT` and `REC_MISS_RIGHT` are held to a floor but not predicted, because the specification leaves the tile-cache geometry open. Only `counters_b2b_page_vary` delays the memory model's close of a frame past the next frame's first request, which elsewhere comes 5 cycles after the interrupt that closes it, and requests that meet in one cycle of the sequencer run only in `unit-regs` with stubs, because the harness cannot see the cycle a frame ends (test plan, section "Not covered").
- Some harness checks are weaker than they look, because the ports show neither the phantom steps nor which plane's last response ends a frame. The phantom sweeps rest on an argument, only three tests bring a request up to the stop limit after an error or an ABORT, the three events at the 16-ID read limit were placed from runs of this RTL, and the frame-end read check passes with a margin of thousands of cycles. The frame-end fault that no test catches is proved equivalent by `make formal-equiv-frame-end` under the AXI4 order of AW and B, which the memory model checks on itself (test plan, sections "Not covered", "Reads at the limit and at the frame end" and "Frame end after both planes").
- The AXI handshake in the first cycle after reset is only offered by the memory, because the block raises no request before START. The split into bursts is checked but not predicted, because the specification leaves it open beyond the 4 KB rule, `make netlist-x` models `fakeram7_128x64` from the 256x32 macro model, and the proofs take reset at whole clock cycles (test plan, sections "Not covered", "Netlist runs" and "Formal proofs").
- The column-cyclic horizontal window leaves `tmk_hagg_lane` no smaller after synthesis (`make synth UNIT=tmk_hagg_lane`), and the power it was meant to save was not measured, because no make target measures power (design review, section "Power, size and repeated logic").
- `tmk_cwgt` copies struct fields one by one, so a missed field is caught only by lint, `tmk_cwgt_hweight` has no valid of its own, `tmk_post_write` relies on its packers to offer no burst during an abort, and `tmk_tcache` elaborates only at the default cache geometry (design document, section "Known limits").
- The 6% accuracy limit counts only valid non-occluded pixels more than one level off, as the specification defines it (section "Accuracy"). A reading that also counted invalid pixels would miss it, at a strict rate of 26.78% (`make test`, `accuracy_320x240_d64`).
- A reading of the split modules left these weaknesses in the RTL. The handshake assertions of `tmk_top_read_skid` and `tmk_top_packet_skid` are new, so the equivalence proofs, which ignore assertions, say nothing of them, and their flush assertions repeat those of `tmk_skid`. Eight new modules copy a `SYNCASYNCNET` waiver that `rtl/lint_waivers.vlt` already gives every file. The side fields of a horizontal group pass between `tmk_hagg_slot` and `tmk_hagg_out` as seven loose ports, not one struct. `tmk_vagg_lane` and `tmk_hagg_lane` state their stage counts as literals beside `VaggStages` and `$clog2(Window)`. The decode and checks of `tmk_regs` still index the stride registers from `RegPlaneFirst`, not by their new names. `tmk_vagg_out` takes `ndisp_i` only to recompute the group count for an assertion, and `tmk_tcache_fifo` names two outputs `input_*`.
