# Temuka-SDE

Temuka-SDE is a stereo depth engine IP in SystemVerilog. It reads a left and a
right 1280x800 YUV 4:2:0 frame over AXI4, rectifies both through a mesh per
camera, matches them with census costs aggregated under adaptive colour weights
over a 31-pixel window in two passes, and writes a 7.4 fixed-point disparity
plane (128 levels) and an 8-bit confidence plane back over AXI4. Software
programs it through APB4 registers. The engine evaluates 16 disparities a cycle,
so a pixel at 128 levels takes 8 cycles, aimed at 400 MHz on ASAP7.

This tree is version 1.0, and the `ID` register reads 0x544D4B10. The
[release notes](doc/release_notes.rst) list the configurations tested, the
results against the limits and the known issues in one page. The tree is a
release candidate, because one sign-off check is not met yet: the layout of
`tmk_lbuf` (see the known issues).

```
          APB4                                     AXI4 AR/R                AXI4 AW/W/B
            |                                          |                         ^
        tmk_regs --- shadow config, start, abort ---> tmk_rd                     |
                                                  /     |      \                 |
                                      tmk_mesh <-'      |       `-> line fills   |
                                   samples |            v            v           |
                                           +--> tmk_tcache L    tmk_tcache R     |
                                                       \            /            |
                                                        tmk_remap               |
                                                           | rectified pixels    |
                              census ring  tmk_lbuf  aggregation ring            |
                                        \     ^  |                               |
                                         tmk_cwgt (census, weights)              |
                                               | column packets                  |
                         tmk_vagg -> tmk_hagg -> tmk_sel -> tmk_post ------------+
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
- Skid buffers in `tmk_top` and a registered abort keep every combinational
  path from an input to an output inside one unit.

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
| `make full-frame` | One 1280x800 frame |
| `make model-accuracy`, `make model-tuning` | Accuracy and the `UNIQUENESS` sweep on the reference models |
| `make synth`, `make synth UNIT=<module>` | Synthesis and timing of the whole design or of one unit |
| `make pnr PNR_UNIT=<module>` | Layout of one unit in the OpenROAD flow on ASAP7 |
| `make netlist-x`, `make netlist-test` | The netlist of `make synth` leaving reset from an unknown state in Icarus, and in top-level tests |

Tools: Verilator 5.052, Yosys 0.69 with read_slang, slang, SymbiYosys, Verible,
OpenROAD with the ASAP7 platform of OpenROAD-flow-scripts, g++ and Python 3.
Large inputs are rendered at run time by the harness.

## Results

Every figure below was measured by the make target named in its row. The rows
of `make test`, `make coverage`, `make formal` and `make mutants` come from the
`.ci/run` of 26520b0 described below, and those of `make synth`, `make
netlist-x`, `make netlist-test` and `make full-frame` from a clone of f06ad54.
Its RTL differs from this tree's only inside the assertion blocks of three
files (43cfaf6), which synthesis does not read. The rows of `make model-tuning`
and `make synth UNIT=<module>` come from earlier runs that were not repeated on
this tree. The second kind compares two versions of a module by design. The two throughput strips
run with the left-right check, the median and the uniqueness test off (the
frame at the reset settings shows the whole-frame rate with them on).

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
| The same three rates of the fixed-point model, equal to the block's on every pixel | 5.26%, 21.52%, 26.78%; double model 5.40%, 21.50%, 26.91% | as above | `make model-accuracy` |
| Reset value of `UNIQUENESS` on the tuning scene set (eight scenes of each kind in eight groups, none shared with the accuracy set): lowest pooled invalid share among the settings whose bad rate meets 6% in every group | ratio 16, floor 0: worst group 5.87% bad, pooled 4.62% bad, 18.63% invalid, 23.25% strict (double model 4.69%, 18.42%, 23.10%); 48 of the 60 settings of the grid qualify | 6% | `make model-tuning` |
| Line and branch coverage per unit | 100% of lines and of branches in every unit (1,557 lines and 860 branches, nine points excluded with reasons); the functions of `tmk_pkg`, counted on their own, 23 of 23 lines and 5 of 5 branches | 90% | `make coverage` |
| Functional cover bins of the test plan | 34 of 34 reached | every bin | `make coverage` |
| Proofs | read tracker at sixteen IDs, line-buffer ring at 3x5 pixels on 4 banks and at 2x9 pixels on 8 banks with reach 3, all unbounded, and eight mutants proved equivalent (seven by eqy, one by a SymbiYosys miter) | every property proved | `make formal` |
| Proofs, aggregation ring, each run by its own target outside the CI run above, on a machine shared with a layout and other runs (load 8 to 12 on 8 cores) | every property but the frame bound at 2x9 pixels on 8 banks with reach 3, row pad 0, frame pad 3 and any pixel period from 2 to 8, unbounded (abc pdr, 166 s, 103 s of CPU time); its three covers (a whole frame, and one after a frame start or an abort that dropped words) reached by step 52 (63 s, 37 s of CPU time); the frame bound at the aggregation ring's 32 banks and reach 15 on 2x33 pixels, 180 cycles at pixel period 2, unbounded (k-induction at depth 184, 72 s, 83 s of CPU time in two solvers); the same harness at 32 banks in Verilator for 1,000,000 cycles, 2,020 frames ended | every property proved | `make formal` (`formal-lbuf-agg-prove`, `formal-lbuf-agg-cover`, `formal-lbuf-agg-bound`, `formal-lbuf-agg-sim`) |
| Mutant table of deliberate test bugs | 54 rows: 40 killed, 8 proved equivalent, 0 waived, 6 removed (lines gone) | every run row killed or proved, at most 2 waived | `make mutants` |
| Whole design after synthesis, shipping configuration | 1,450,051 cells in all and 545,056 distinct (each part module counted once, the sixteen lanes of each pass being one module), 457,351 um2 with the RAM macros (before buffering); of these the glue outside the parts is 14,256 cells and 2,313.1 um2 in `tmk_top`, 17,303 and 2,702.5 in `tmk_vagg` and 18,982 and 2,841.7 in `tmk_hagg`; 955 s with two runs at a time beside a layout and the test suite, peak 5.3 GB | none | `make synth` |
| Whole-design setup and reset-recovery slack at the slow corner, 2,500 ps, parts buffered, no placement | +967.8 ps worst (inside `tmk_vagg`, from the column counter to a lane's cost register), +1,103.9 ps worst between units (shadow configuration of `tmk_regs` into `tmk_post`), 0 of 276,911 endpoints failing | 0 | `make synth` |
| Combinational paths from an input to an output through more than one unit | 0 (2,301 listed before the skid buffers, a path listed once for each unit it passes) | 0 | `make synth` |
| Synthesized netlist started from an unknown state in Icarus, reset held for 16 cycles with idle inputs, then 200 cycles, the outputs of the three aggregation-lane modules driven unknown | 8 of 8 control outputs (PREADY, PSLVERR, every AXI valid and ready, irq) known at all 217 samples, and valid, ready and irq low in reset; iverilog 1 min 41 s and 3.34 GB, vvp 25 s and 1.00 GB | every control output known | `make netlist-x` |
| `path_16x16_d16` on the whole synthesized netlist, then `full_radial_random_census` on the same build | both pass, 0 of 256 and 0 of 4,608 pixels differing from the model; build 940 s beside a layout, largest step 2.05 GB (Verilator on `tmk_sel`), runs 10 s and 97 s | pass | `make netlist-test` |
| `tmk_hagg_lane` before and after the column-cyclic window | 24,839 and 24,918 cells, 3,766 and 3,792 um2 | none | `make synth UNIT=tmk_hagg_lane` |
| `tmk_hagg` before and after (total-weight lane sized for one group) | 437,796 and 426,104 cells, 66,600 and 65,128 um2 | none | `make synth UNIT=tmk_hagg` |
| `tmk_post_write`, the write manager of `tmk_post`, slow corner at 2,500 ps, no placement | 765 cells, 101.2 um2, worst setup slack +1,292.5 ps (`frame_start_i` to `burst_take_o`) | none | `make synth UNIT=tmk_post_write` |
| Weight generator of `tmk_cwgt` as one module (`tmk_cwgt_weight`, at 94281d2), then split into its vertical and horizontal parts | 56,248 cells and 7,657 um2 as one module, then 33,282 cells and 4,833 um2 (`tmk_cwgt_vweight`) and 22,337 cells and 2,800 um2 (`tmk_cwgt_hweight`), and with their shared functions in `tmk_pkg` 33,215 cells (+1,402.3 ps) and 22,282 cells (+1,427.0 ps) | none | `make synth UNIT=<module>` |

`.ci/run` passed on a clean clone of 26520b0 with an empty HOME in 1,235 s,
beside the detailed routing of the third `tmk_lbuf` layout, which held 16 to 21
GB of the machine's 24 GB, so part of the run went to swap. The stages ran side
by side and passed at lint 149 s, elab 154 s, formal 439 s, test 962 s,
coverage 1,125 s and mutants 1,235 s, with 105 top-level tests in the list and
103 of them under coverage. An earlier run on 99c7826 with the machine to
itself took 729 s. Later commits change only documents.

### Layout

The whole block, about 1.44 million cells after synthesis, is far above what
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
| `tmk_regs` | 20,698 | 2,763 | 44.4% | +545.7 | +36.2 | 0 | pass | 1afcc80, unit RTL unchanged since |
| `tmk_rd` | 3,842 | 514 | 44.7% | +1,261.0 | +36.9 | 0 | pass | 1afcc80, unit RTL unchanged since |
| `tmk_mesh` | 28,285 | 5,531 | 40.9% | +810.0 | +2.2 | 0 | pass | 591bf05, unit RTL unchanged since |
| `tmk_remap` | 12,966 | 1,715 | 40.4% | +997.2 | +33.7 | 0 | pass | 591bf05, unit RTL unchanged since |
| `tmk_tcache_tag` (left cache) | 38,099 | 5,164 | 41.7% | +516.3 | +38.7 | 0 | pass | e58f2aa, unit RTL unchanged since |
| `tmk_tcache_data` (left cache, with its 16 macros) | 13,024 | 7,509 | 40.6% | +854.0 | +9.5 | 0 | pass | 94281d2, under the former layout wrapper, logic unchanged since |
| `tmk_tcache_miss` (left cache) | 5,507 | 738 | 41.4% | +702.5 | +40.5 | 0 | pass | 235050c, under the former layout wrapper, logic unchanged since |
| `tmk_tcache` input and sample FIFOs (left cache, `tmk_tcache_fifo_layout`) | 19,914 | 2,897 | 40.5% | +894.7 | +45.1 | 0 | pass | 1ad3c99, unit RTL unchanged since |
| `tmk_lbuf` (with its 104 macros), first attempt | 53,353 after synthesis | 234,731 after synthesis | 60.5% | −400.6 after placement, no clock tree | not reached | not reached | fail (detailed placement, setup) | 6f751cb, RTL changed since |
| `tmk_lbuf` (with its 104 macros), second attempt | 53,353 after synthesis | 234,731 after synthesis | 60.5% | −400.6 after placement, no clock tree | not reached | not reached | fail (stopped in detailed placement, setup) | 39982b4, RTL changed since |
| `tmk_lbuf` (with its 104 macros), third attempt, registered columns and banks placed by hand | 61,369 after synthesis | 236,110 after synthesis | 51% | +90.2 after the clock tree, estimated wires | +20.0 after the clock tree | 15,883 after the first routing iteration, 3,265 at 80% of the second | fail (stopped in detailed routing) | 56664ba with the floorplan of 8bcf001, RTL changed since only in assertions |
| `tmk_cwgt_census` | 9,830 | 1,278 | 40.3% | +997.2 | +36.8 | 0 | pass | 591bf05, RTL changed since only in an assertion (43cfaf6) |
| `tmk_cwgt_vweight` | 37,041 | 5,307 | 41.8% | +727.7 | +30.4 | 0 | pass | b1975c0, RTL changed since only in an assertion (43cfaf6) |
| `tmk_cwgt_hweight` | 22,819 | 2,905 | 39.9% | +715.3 | +48.5 | 0 | pass | b1975c0, unit RTL unchanged since |
| `tmk_vagg_lane` | 39,431 | 5,751 | 41.4% | +200.6 | +37.5 | 0 | pass | b1975c0, unit RTL unchanged since |
| `tmk_hagg_lane` | 28,189 | 4,019 | 40.6% | +499.1 | +46.8 | 0 | pass | 591bf05, unit RTL unchanged since |
| `tmk_hagg_lane` with one group (total-weight lane of `tmk_hagg`) | 10,031 | 1,416 | 40.8% | +1,064.8 | +45.6 | 0 | pass | b1975c0, unit RTL unchanged since |
| `tmk_post_lr` (with `tmk_post_delay` and its macro) | 12,249 | 2,194 | 40.6% | +524.0 | +27.2 | 0 | pass | 5fb8fbc, unit RTL unchanged since |
| `tmk_post_median` (with its 10 macros), first attempt | 6,837 | 4,589 | 40.5% | +1,041.6 | −7.2 | 0 | fail (hold) | 94281d2 |
| `tmk_post_median` (with its 10 macros), second attempt | 6,914 | 4,594 | 40.6% | +1,042.5 | +6.7 | 0 | pass | 85e7a84, unit RTL unchanged since |
| `tmk_post_plane` (disparity plane) | 23,455 | 3,339 | 41.0% | +653.6 | +39.2 | 0 | pass | 1ad3c99, unit RTL unchanged since |
| `tmk_post_write` | 1,465 | 150 | 53.3% | +1,197.5 | +44.4 | 0 | pass | ea7328a, unit RTL unchanged since |
| `tmk_sel_tree` | 16,664 | 2,526 | 41.1% | +1,162 | +28.9 | 0 | pass | 591bf05, unit RTL unchanged since |
| `tmk_sel_norm` | 39,695 | 5,408 | 40.5% | +497.1 | +24.8 | 0 | pass | 591bf05, unit RTL unchanged since |
| `tmk_sel_ring` | 31,207 | 4,545 | 40.3% | +426.1 | +45.2 | 0 | pass | 591bf05, unit RTL unchanged since |
| `tmk_sel_finish` | 9,484 | 1,539 | 41.9% | +1,112.6 | +26.8 | 0 | pass | 1afcc80, unit RTL unchanged since |
| `tmk_sel_glue_layout` (`tmk_sel_best` and the left result FIFO of `tmk_sel`) | 8,344 | 1,135 | 41.3% | +1,068.1 | +46.1 | 0 | pass | 5b34453, unit RTL unchanged since |
| `tmk_top_glue_layout` (read request and column packet skids of `tmk_top`) | 19,345 | 2,773 | 22.7% | +989.2 | +37.0 | 0 | pass | cda8230, unit RTL unchanged since |
| `tmk_vagg_glue_layout` (output FIFO of `tmk_vagg`) | 12,332 | 1,785 | 42.1% | +1,021.1 | +36.1 | 0 | pass | cda8230, unit RTL unchanged since |
| `tmk_hagg_glue_layout` (output FIFO of `tmk_hagg`) | 17,311 | 2,564 | 41.8% | +1,087.3 | +32.9 | 0 | pass | cda8230, unit RTL unchanged since |

"Unit RTL unchanged since" means that the unit and every module it instantiates
have the same source files in this tree, and that the SDC differs at most in
the parameters of other units. "RTL changed since only in an assertion" means
that the change lies inside an assertion block, which neither synthesis nor the
layout reads. The RTL column names the commit of the clone that ran the layout. The [integration guide](doc/integration.rst) gives the
parts and utilizations (section "Synthesis and layout"), the glue wrappers
("Glue wrappers"), the attempts of `tmk_lbuf` and why the older rows stand
("Layout runs"), and the whole-block area sum ("Layout area").

## Known issues

- `tmk_lbuf` misses the layout check after three attempts (`make pnr PNR_UNIT=tmk_lbuf`), so the whole-block area is not formed. The first two missed setup by 400.6 ps at WC after placement, on the path through the rotation of the aggregation ring to the port `agg_col_o`, and could not legalize the resizer's buffers over the macros. For the third, both columns were registered after their bank selection (56664ba) and the banks were placed by hand with a cell channel on every pin edge (8bcf001). It passed placement, the clock tree (setup +90.2 ps at WC, hold +20.0 ps at BC, on estimated wires) and global routing with no overflow, and was stopped in detailed routing after 2 hours 27 minutes at up to 21 GB, with 15,883 violations after the first iteration (most of them on M2) and 3,265 at 80% of the second. Every other unit and part passes (integration guide, section "Layout runs").
- The whole-design timing of `make synth` has no placement and no hold check, so it leaves out wire load, the routing between units and the clock tree across units. Its search for combinational paths through more than one unit stops at 2,000 paths for one pair of unit pins (integration guide, section "Timing without placement").
- `make netlist-test` runs the netlist in Verilator with no X propagation and no timing, and traces no mismatch to one part. `make netlist-x` leaves the aggregation lanes unknown and tries one idle input pattern for 200 cycles after reset (test plan, section "Netlist runs").
- A frame start relies on an empty read path, because the read-request skids of `tmk_top` are cleared on an abort only, as `tmk_rd` is. This is checked in every top-level test and aimed at by `skid_abort_*`, but argued, not proved, for every sequence (test plan, section "Aborts with held reads").
- The line-buffer ring is proved at small sizes only. At the aggregation ring's own 32 banks and reach 15 only the frame bound at pixel period 2 is proved. Its window, order and position properties are proved at 8 banks and reach 3 in the same shape, for every pixel period from 2 to 8 (`make formal`), and only simulated at 32 banks, where trials of abc pdr were stopped unfinished. Wider frames and the bank rotation of `tmk_lbuf` are checked only in simulation. The read-tracker proof assumes that the clients and the memory keep the rules of the specification and of AXI4, and leaves out the arbitration order between clients (test plan, section "Formal proofs").
- Of the 54 mutant rows, 40 are killed by their tests and eight are proved equivalent (`make mutants`, `make formal`), seven by eqy and m014 by a SymbiYosys miter, because eqy did not prove its partition. m014 is proved at a reduced size, because the induction at the shipping size did not finish in 20 minutes, and m024 at a reduced size to keep `make formal` short. m027 and m040 only for the synthesized design, not for the assertion their logic feeds, and m041 at the shipping parameters only. Six rows are removed because their lines are gone, none is waived, and m065 is killed only by the configuration assertion of `tmk_hagg` (test plan, section "Mutants").
- The column-cyclic horizontal window loads 16 flops per lane and group instead of shifting 480, but the lane does not get smaller (24,918 cells against 24,839, `make synth UNIT=tmk_hagg_lane`), and power was not measured.
- `make coverage` excludes nine points, each with its reason in `dv/coverage/exclusions.txt`, and leaves out the two throughput strips to keep the stage near ten minutes (test plan, section "Line and branch coverage").
- `REC_MISS_LEFT` and `REC_MISS_RIGHT` are compared with the port and held to a floor, but not predicted, because the specification leaves the tile-cache geometry open. In every test the next frame's first request came 5 cycles after the interrupt, so only `counters_b2b_page_vary` (count closed 200 cycles after the interrupt) hands the port to the next frame before the close. Requests that meet in one cycle of the sequencer are checked only in `unit-regs` with stubs (test plan, section "Not covered").
- At 32 levels or fewer the engine runs slightly slower than one pixel per period. The census ring reads one column every two cycles at every level count and spends six cycles on the three pad steps of each row end, and `tmk_sel` and `tmk_post` also pace the engine there. Only 128 levels has a throughput target (design review, section "Line-buffer column registers").
- Some harness checks are weaker than they look: the phantom sweeps rest on an argument and put at least one point inside the steps, the check for outstanding reads at a normal frame end passes with a wide margin, and only `held_error_reads`, `held_error_writes` and `skid_abort_after_start` bring a request to the request-stop limit. A fault that ends the frame after the last burst of either plane instead of both was caught by no test in a scratch copy. Both planes take their last pixel in the same cycle and every earlier burst must be answered before the frame can end, so the two conditions can differ for a few cycles at most, which is argued, not proved (test plan, sections "Not covered" and "Frame end after both planes").
- The block raises no AXI request before START, so an AXI handshake in the first cycle after reset is only offered by the memory, while the APB access in that cycle is made in every test. The split into bursts is checked against the specification but not predicted, `make netlist-x` models four macro shapes from the 256x32 one, and the proofs take reset at whole clock cycles (test plan, sections "Not covered", "Netlist runs" and "Formal proofs").
- No mutant row has been drawn from `tmk_pkg` yet, so the colour distance is reached only by m043, and the weight lookup and the burst-length function by no row (test plan, section "Mutants").
- `tmk_cwgt` copies the fields between its step structs one by one, `tmk_cwgt_hweight` has no valid of its own, `tmk_post_write` relies on its packers to offer no burst during an abort, and `tmk_tcache` elaborates only at the default cache geometry (design document, section "Known limits").
- The logic written in `tmk_vagg`, `tmk_hagg` and `tmk_sel` themselves has no layout of its own, only their lanes, parts and output FIFOs have (about 7,200, 4,200 and 2,200 cells are left out, counted in a Yosys run that no make target repeats). The three units cannot be taken whole at a reduced size, because the package fixes their widths from the default configuration, so that logic would first need modules of its own (integration guide, section "Glue wrappers").
- The accuracy limit of 6% is read as valid non-occluded pixels more than one level off, and pixels marked invalid are counted apart (21.52%) and together with them in the strict rate (26.78%), which has no limit. A reading that counted an invalid pixel as off would miss the limit (specification, section "Accuracy").
- The layout wrappers in `syn/pnr` repeat a few constants of their units, and `make lint` only checks that they elaborate, not that the constants stay equal (integration guide, section "Glue wrappers").
