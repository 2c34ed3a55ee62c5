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
them fails. Each target also runs alone. `make lint` runs Verilator `-Wall` and
slang on the simulation build (`rtl/tmk.f`) and the synthesis build
(`syn/tmk_syn.f`). `make test` runs the unit testbenches, the reference model's
own tests and the top-level tests of `dv/tests/list` from random initial state
with assertions on. `make elab` reads the whole design into Yosys and fails on a
latch, a combinational loop, an undriven or multiply driven net, or an inferred
memory over 4,096 bits.

`make formal` runs the SymbiYosys proofs of the read tracker (`formal/rd`) and
of the line-buffer ring (`formal/lbuf`), each with a Verilator run of the same
checks as concurrent assertions, and the eqy equivalence proofs of the mutants
that survive their tests (`formal/equiv`, one of them still a SymbiYosys miter). Every proof is unbounded (only the cover searches are bounded), and an
undecided proof fails. `make coverage` rebuilds the harness with line and
functional coverage, runs the list without the two throughput strips, fails
below 90% of lines or branches in any unit and fails when a cover bin of
`dv/coverage/cover_bins.txt` is empty. `make mutants` applies each row of the
table of deliberate test bugs in `dv/mutants/table.tsv` to a copy of the tree
and runs the row's test, which must fail.

Other targets: `make full-frame` runs one 1280x800 frame, `make model-accuracy`
runs the accuracy measurement on the reference models, `make model-tuning`
sweeps the uniqueness ratio and the margin floor on the tuning scene set from
which the reset value of `UNIQUENESS` was chosen, `make synth`
synthesizes and times the whole design (or one unit with `UNIT=<module>`),
`make pnr PNR_UNIT=<module>` takes one unit through the OpenROAD flow on ASAP7
with the shared configuration and constraints in `syn/pnr/`, and `make
netlist-x` and `make netlist-test` run the linked netlist of `make synth`. The
first resets it from an unknown state in Icarus with the ASAP7 cell models and
checks that every control output is known. The second runs top-level tests of
the harness on the whole netlist against the reference model, `path_16x16_d16`
unless `GLS_TESTS` names others. Verilator builds each distinct part module of
the netlist once as a library, and then the glue of `tmk_top` and the harness
against those libraries, so that no RTL of the design but its package is in
the build. Neither target is part of CI.

`make synth` maps `tmk_top` at the shipping configuration with the RAM macros
of the wrapper in 16 separate Yosys runs, one for the glue of `tmk_top`, one
per distinct unit module (the two caches differ in their parameters) and one
per distinct lane module. The sixteen lanes of each pass are one module, mapped
once and instantiated sixteen times. It buffers each part netlist on its own
with OpenROAD's `repair_design`, links the buffered parts under `tmk_top` and
times the whole with OpenSTA at the slow corner against
`syn/pnr/constraint.sdc`. It also lists the combinational paths from an input
to an output of each unit and fails on a chain of them through more than one
unit. The timing has no placement, so it leaves out wire load, the routing
between units and the clock tree across units.

The whole block, about 1.44 million cells after synthesis, is far above what
one layout run on this machine holds (about 60,000 cells take 18 GB). Layout
therefore goes unit by unit from one configuration and one SDC, and `tmk_vagg`,
`tmk_hagg` and `tmk_sel` go by lane or part. The per-unit layouts cover
placement, clock tree, routing and both corners inside each unit. Together
with `make synth` they leave out the routing between units and the clock tree
across units.

Tools: Verilator 5.052, Yosys 0.69 with read_slang, slang, SymbiYosys, Verible,
OpenROAD with the ASAP7 platform of OpenROAD-flow-scripts, g++ and Python 3.
Large inputs are rendered at run time by the harness. The SoC-level view of the
block is in [doc/integration.rst](doc/integration.rst).

## Results

Every figure below was measured by the make target named in its row, on the
RTL of this tree. The rows of `make test`, `make coverage`, `make formal` and
`make mutants` come from the `.ci/run` of 99c7826 described below, and those of
`make synth`, `make netlist-x`, `make netlist-test` and `make full-frame` from
a clone of 5b34453, whose RTL is that of this tree. The two throughput strips
run with the left-right check, the median and the uniqueness test off (the
frame at the reset settings shows the whole-frame rate with them on).

| Figure | Result | Limit | Target |
|---|---|---|---|
| Steady-state cycles per output pixel, 128 levels, identity mesh, 100-cycle latency, 25% ready stalls, read data reordered and interleaved across IDs (rows 16 to 63 of 1280x96) | 7.97 | 8.5 | `make test` (`path_throughput_identity`) |
| The same with a mesh moving sources up to 40 rows | 7.97 | 10 | `make test` (`mesh_throughput_vertical`) |
| Interleaving under the two strips: R beats interleaved across IDs, and bursts completed ahead of an older one | 2,243 and 255 of 5,081 bursts, and 2,846 and 356 of 7,138 bursts | at least one interleaved beat per 16 bursts, and one burst ahead of an older one | `make test` (the two strips) |
| Whole-frame cycles per pixel, 1280x96, and latency from START to the first W beat | 8.57, 77,701 cycles | none | `make test` (`path_throughput_identity`) |
| One 1280x800 frame at 128 levels at the reset settings, radial meshes on both cameras, random memory latency of 1 to 160 cycles with READY drops: pixels differing from the model, cycles from reset to the end of the test, cycles per pixel, frame rate at 400 MHz | 0 of 1,024,000 (114,119 invalid in the model at `UNIQUENESS` 0x0010), 8,268,403 cycles, 8.07, 48.4 frames per second | 0 pixels, 30 frames per second | `make full-frame` |
| Bit-exactness against the fixed-point model | 0 mismatching pixels in every compared frame of the list | 0 | `make test` |
| Refined pixels more than 1/16 pixel off a double-precision parabola | 0 of 7,357 (largest error 0.031 pixel) | 0 | `make test` (`refine_parabola`) |
| Accuracy, 320x240, 64 levels, accuracy scene set pooled, reset settings (`UNIQUENESS` 0x0010): valid non-occluded pixels more than one level off | 5.26% (slanted 0.42%, steps 0.46%, periodic 14.22%, flat 5.93%); double model 5.40% (0.45%, 0.50%, 14.49%, 6.16%) | 6%; double model + 1 point | `make test` (`accuracy_320x240_d64`) |
| Same scenes, non-occluded pixels marked invalid | 21.52% (1.62%, 1.43%, 64.41%, 18.79%); double model 21.50% (1.53%, 1.33%, 64.81%, 18.49%) | double model + 1 point | `make test` (`accuracy_320x240_d64`) |
| Same scenes, strict rate (invalid or more than one level off) | 26.78% (2.04%, 1.88%, 78.63%, 24.71%); double model 26.91% (1.99%, 1.83%, 79.31%, 24.65%) | none | `make test` (`accuracy_320x240_d64`) |
| The same three rates of the fixed-point model, equal to the block's on every pixel | 5.26%, 21.52%, 26.78%; double model 5.40%, 21.50%, 26.91% | as above | `make model-accuracy` |
| Reset value of `UNIQUENESS` on the tuning scene set (eight scenes of each kind in eight groups, none shared with the accuracy set): lowest pooled invalid share among the settings whose bad rate meets 6% in every group | ratio 16, floor 0: worst group 5.87% bad, pooled 4.62% bad, 18.63% invalid, 23.25% strict (double model 4.69%, 18.42%, 23.10%); 48 of the 60 settings of the grid qualify | 6% | `make model-tuning` |
| Line and branch coverage per unit | 100% of lines and of branches in every unit (1,537 lines and 844 branches, nine points excluded with reasons); the functions of `tmk_pkg`, counted on their own, 23 of 23 lines and 5 of 5 branches | 90% | `make coverage` |
| Functional cover bins of the test plan | 34 of 34 reached | every bin | `make coverage` |
| Proofs | read tracker at sixteen IDs, line-buffer ring at 3x5 pixels on 4 banks and at 2x9 pixels on 8 banks with reach 3, all unbounded, and eight mutants proved equivalent | every property proved | `make formal` |
| Mutant table of deliberate test bugs | 54 rows: 40 killed, 8 proved equivalent, 0 waived, 6 removed (lines gone) | every run row killed or proved, at most 2 waived | `make mutants` |
| Whole design after synthesis, shipping configuration | 1,441,762 cells in all and 536,767 distinct (each part module counted once, the sixteen lanes of each pass being one module), 455,912 um2 with the RAM macros (before buffering); of these the glue outside the parts is 14,256 cells and 2,313.1 um2 in `tmk_top`, 17,303 and 2,702.5 in `tmk_vagg` and 18,982 and 2,841.7 in `tmk_hagg`; 1,502 s with two runs at a time beside a layout, a CI run and a full frame, peak 5.3 GB | none | `make synth` |
| Whole-design setup and reset-recovery slack at the slow corner, 2,500 ps, parts buffered, no placement | +967.8 ps worst (inside `tmk_vagg`, from the column counter to a lane's cost register), +1,103.9 ps worst between units (shadow configuration of `tmk_regs` into `tmk_post`), 0 of 271,729 endpoints failing | 0 | `make synth` |
| Combinational paths from an input to an output through more than one unit | 0 (2,301 listed before the skid buffers, a path listed once for each unit it passes) | 0 | `make synth` |
| Synthesized netlist started from an unknown state in Icarus, reset held for 16 cycles with idle inputs, then 200 cycles, the outputs of the three aggregation-lane modules driven unknown | 8 of 8 control outputs (PREADY, PSLVERR, every AXI valid and ready, irq) known at all 217 samples, and valid, ready and irq low in reset; iverilog 2 min 24 s and 3.27 GB, vvp 36 s and 0.97 GB | every control output known | `make netlist-x` |
| `path_16x16_d16` on the whole synthesized netlist, then `full_radial_random_census` on the same build | both pass, 0 of 256 and 0 of 4,608 pixels differing from the model; build 1,278 s beside other runs, largest step 2.05 GB (Verilator on `tmk_sel`), runs 74 s and 264 s | pass | `make netlist-test` |
| `tmk_hagg_lane` before and after the column-cyclic window | 24,839 and 24,918 cells, 3,766 and 3,792 um2 | none | `make synth UNIT=tmk_hagg_lane` |
| `tmk_hagg` before and after (total-weight lane sized for one group) | 437,796 and 426,104 cells, 66,600 and 65,128 um2 | none | `make synth UNIT=tmk_hagg` |
| `tmk_post_write`, the write manager of `tmk_post`, slow corner at 2,500 ps, no placement | 765 cells, 101.2 um2, worst setup slack +1,292.5 ps (`frame_start_i` to `burst_take_o`) | none | `make synth UNIT=tmk_post_write` |
| Weight generator of `tmk_cwgt` as one module (`tmk_cwgt_weight`, at 94281d2), then split into its vertical and horizontal parts | 56,248 cells and 7,657 um2 as one module, then 33,282 cells and 4,833 um2 (`tmk_cwgt_vweight`) and 22,337 cells and 2,800 um2 (`tmk_cwgt_hweight`), and with their shared functions in `tmk_pkg` 33,215 cells (+1,402.3 ps) and 22,282 cells (+1,427.0 ps) | none | `make synth UNIT=<module>` |

### Layout

Each unit is laid out on its own by `make pnr PNR_UNIT=<unit>` at the
shipping configuration, with `syn/pnr/config.mk` and `syn/pnr/constraint.sdc`
at 2,500 ps, and `tools/pnr_check.py` reads the figures from the flow's
reports. A unit passes when every net is routed with 0 router DRC violations
and has no negative setup or hold slack at the slow corner (WC) or the fast
corner (BC). The table gives setup at WC and hold at BC. `tmk_sel`, `tmk_cwgt`, `tmk_post` and
`tmk_tcache` are above what one run holds, so their parts are laid out
instead, each with the parameters that its unit gives it. Cells and area count
logic cells and macros, without fill, tap and decap cells.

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
| `tmk_lbuf` (with its 104 macros), first attempt | 53,353 after synthesis | 234,731 after synthesis | 60.5% | −400.6 after placement, no clock tree | not reached | not reached | fail (detailed placement, setup) | 6f751cb |
| `tmk_lbuf` (with its 104 macros), second attempt | 53,353 after synthesis | 234,731 after synthesis | 60.5% | −400.6 after placement, no clock tree | not reached | not reached | fail (stopped in detailed placement, setup) | 39982b4, unit RTL unchanged since |
| `tmk_cwgt_census` | 9,830 | 1,278 | 40.3% | +997.2 | +36.8 | 0 | pass | 591bf05, unit RTL unchanged since |
| `tmk_cwgt_vweight` | 37,041 | 5,307 | 41.8% | +727.7 | +30.4 | 0 | pass | b1975c0, unit RTL unchanged since |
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

"Unit RTL unchanged since" means that the source files of the unit and of
every module it instantiates are the same in this tree, and that the SDC
differs at most in the parameters of other units. A commit in the RTL column is
the commit of the clone that ran the layout. Why the older rows still stand,
and the hold margin that the configuration keeps since 85e7a84, are explained
in the [integration guide](doc/integration.rst), section "Layout runs".

`tmk_cwgt` is laid out as its three parts, `tmk_cwgt_census`,
`tmk_cwgt_vweight` and `tmk_cwgt_hweight`. `tmk_post` is laid out as its parts
`tmk_post_lr` (which holds `tmk_post_delay`), `tmk_post_median`, the disparity
instance of `tmk_post_plane` and the write manager `tmk_post_write`. Outside
these instances `tmk_post` holds only wires. The confidence instance of
`tmk_post_plane` differs only in its pixel width (`PixelBytes` 1 against 2).
The parts of the left tile cache, the one with the deeper sample FIFO, are
laid out with the depths that it gives them (`make pnr
PNR_UNIT=tmk_tcache_tag`, and likewise `tmk_tcache_miss` and
`tmk_tcache_data`). Their stage types default to the ones in `tmk_pkg` that
`tmk_tcache` uses. The input and sample FIFOs of `tmk_tcache` have no module
of their own, so they run under the layout wrapper `tmk_tcache_fifo_layout` in
`syn/pnr/`. `tmk_lbuf` is 98% macro area, so it takes a core utilization of
60% instead of the shared 40%, and its legalizer may move a cell up to 200 um
(see below). `tmk_post_write` is
so small that the flow's floorplan rounds its core up to 53% utilization.
The total-weight lane of `tmk_hagg` runs as `make pnr
PNR_UNIT=tmk_hagg_weight_lane`, a name that the configuration maps to
`tmk_hagg_lane` with one group.

Logic outside the units, lanes and parts runs under layout wrappers in
`syn/pnr/` that only instantiate modules of the RTL, with the parameters and
types that their units give them. `tmk_sel_glue_layout` holds the merge loop
stage `tmk_sel_best` and the 16-entry left result FIFO of `tmk_sel`. It leaves
out the input register of `tmk_sel` (484 flops), the candidate masks, the left
credit count and the gating of the output valids. `tmk_top_glue_layout` holds
the three read request skids and the column packet skid of `tmk_top`, and
outside them `tmk_top` has only wires, the frame flush and two line-count
strobes. Its 3,730 pins would not fit the die edge at the shared utilization,
so it takes 20%. `tmk_vagg_glue_layout` and `tmk_hagg_glue_layout` hold the output
FIFO of each pass with its credit count. They leave out the logic written in
the units themselves, which in a Yosys run that kept the FIFOs as modules (no
make target repeats it) took 7,168 cells and 1,678 flops in `tmk_vagg` (the
packet register, the stage registers, the column weight sum and the rotation
back to disparity order) and 4,201 cells and 546 flops in `tmk_hagg` (the
input register, the window slot counters, the weight ordering and the stage
registers).

`tmk_lbuf` has no passing layout after two attempts. The flow's synthesis
gives 53,249 cells and its 104 macros (234,731 um2, almost all of it macro
area), and the die at 60% is 631 um square. In the first attempt the resizer
buffered long nets along routes that cross the 166 um tall macros of the
aggregation ring, and detailed placement could not move 37 of those buffers to
a row within its default reach of about 27 um. The second attempt let the
legalizer move cells up to 200 um. Its search then ran for 70 minutes without
finishing and was stopped, because the placement already missed setup. Both
attempts reached the same timing after the placement repair, −400.6 ps at WC
with estimated wires and no clock tree, on the path from the ring's row
rotation register (`u_agg_ring.step_row_o`) through the rotation of the 31 rows
read from the banks to the output port `agg_col_o`, which arrives at 2,400.6
ps against the 2,000 ps that the port budget of the SDC leaves. The rotation
select fans out across the whole macro array. The runs of the other units on
this tree took 9 to 50 minutes each (`tmk_rd` 540 s, `tmk_regs` 3,020 s beside
the CI run and the whole-design synthesis).

The whole-block area is the sum of the unit and part layouts, with the lanes
of `tmk_vagg` and `tmk_hagg` counted sixteen times, the total-weight lane once
and `tmk_tcache` twice, plus the glue of `tmk_vagg`, `tmk_hagg` and `tmk_top`
from `make synth` (17,303, 18,982 and 14,256 cells, 2,702.5, 2,841.7 and
2,313.1 um2). The layouts of those three glue wrappers are not added, because
the `make synth` terms count the same logic. The confidence instance of
`tmk_post_plane` is counted at the area of the disparity instance, and the
right tile cache at the figures of the left one. Without `tmk_lbuf` the sum is
246,991.3 um2 (the terms are in the [integration guide](doc/integration.rst),
section "Layout area"), and the sum is not formed while `tmk_lbuf` has no
passing layout. With the synthesized area of `tmk_lbuf` (234,730.8 um2) in
place of its layout it would be 481,722 um2, against 455,912 um2 for the whole
design after `make synth` before buffering.

`.ci/run` passed on a clean clone of 99c7826 with an empty HOME in 729 s, with
the machine to itself. The stages ran side by side and passed at lint 101 s,
elab 107 s, formal 283 s, test 644 s, mutants 708 s and coverage 729 s, with
105 top-level tests in the list and 103 of them under coverage. An earlier run
on ec76600, whose RTL and tests are those of this tree, took 2,559 s beside a
layout run, `make synth`, a full frame and a netlist build, and gave the same
results. Later commits change only README.md.

## Known issues

- `tmk_lbuf` misses the layout check after two attempts (`make pnr
  PNR_UNIT=tmk_lbuf`), so the whole-block area is not formed. Its best figure
  is a setup slack of −400.6 ps at WC after the placement repair, with
  estimated wires and no clock tree, on the path from the aggregation ring's
  row rotation register `u_agg_ring.step_row_o` through the rotation of the 31
  rows read from the banks to the output port `agg_col_o` (2,400.6 ps against
  the 2,000 ps that the port budget leaves). The rotation select fans out
  across the 631 um macro array. Neither attempt got through detailed
  placement: the first left 37 buffers on top of macros, and the second, with
  a reach of 200 um, was stopped after 70 minutes of legalization. A register
  stage after the rotation, or a floorplan that keeps the rotation next to the
  banks, is needed, which is an RTL or floorplan change. `make synth`, which
  has no placement and lets the path run on into `tmk_cwgt` instead of ending
  at a port budget, gives `tmk_lbuf` a worst slack of +1,539.0 ps. Every other unit and part passes
  (`make pnr PNR_UNIT=<unit>`), and the glue left out of the layouts is
  described in section "Layout".
- The whole-design timing of `make synth` has no placement and no hold check,
  so it leaves out wire load, the routing between units and the clock tree
  across units. Its search for combinational paths through more than one unit
  stops at 2,000 paths for one pair of unit pins (see the
  [integration guide](doc/integration.rst), section "Timing without
  placement").
- `make netlist-test` runs the whole netlist in Verilator, with no X
  propagation and no timing, and a mismatch is not traced to one part. `make
  netlist-x` leaves the aggregation lanes (about 1 million cells) unknown
  instead of simulating them, and tries one idle input pattern for 200 cycles
  after reset (see the [test plan](doc/test_plan.rst), section "Netlist
  runs").
- A frame start relies on an empty read path, because the read-request skid
  buffers in `tmk_top` are cleared on an abort only, as `tmk_rd` is. Assertions
  at the end of `tmk_top` check this in every top-level test and the
  `skid_abort_*` tests aim at it, but it is argued, not proved, for every
  sequence (see the [test plan](doc/test_plan.rst), section "Aborts with held
  reads").
- The line-buffer ring is proved at two small sizes only, and the aggregation
  ring, wider frames and pixel periods above 2 are checked only in simulation.
  The read-tracker proof assumes that the clients and the memory keep the rules
  of the specification and of AXI4, and leaves out the arbitration order
  between clients (see the [test plan](doc/test_plan.rst), section "Formal
  proofs").
- Of the 54 mutant rows, 40 are killed by their tests and eight are proved
  equivalent (`make mutants`, `make formal`), m014 at a reduced size because
  the induction at the shipping size did not finish in 20 minutes, and m024 at
  a reduced size to keep `make formal` short.
  The proofs of m027 and m040 show that the synthesized design is unchanged,
  not that the assertion their logic feeds still checks, and m041 is proved at
  the shipping parameters only. Six rows are removed because their lines are
  gone, none is waived, and m065 is killed only by the configuration assertion
  of `tmk_hagg` (see the [test plan](doc/test_plan.rst), section "Mutants").
- The column-cyclic horizontal window loads 16 flops per lane and group instead
  of shifting 480, but the lane does not get smaller (24,918 cells against
  24,839, `make synth UNIT=tmk_hagg_lane`), and power was not measured.
- In `make coverage` nine points are excluded with reasons in
  `dv/coverage/exclusions.txt`, and the two throughput
  strips are left out to keep the stage near ten minutes (see the
  [test plan](doc/test_plan.rst), section "Line and branch coverage").
- The line fetches that `REC_MISS_LEFT` and `REC_MISS_RIGHT` count are
  compared with the port and held to a floor taken from the configuration and
  the meshes, but not predicted, because they depend on the geometry of the
  tile caches, which the specification leaves open. In every test the next
  frame's first request came 5 cycles after the interrupt of the frame before,
  so only `counters_b2b_page_vary`, which closes each frame's count 200 cycles
  after the interrupt, hands the port to the next frame before the close.
  Requests that meet in one cycle of the sequencer are checked only in
  `unit-regs`, with the units replaced by stubs (see the
  [test plan](doc/test_plan.rst), section "Not covered").
- The census ring reads one column every two cycles at every level count, and
  at 32 levels or fewer `tmk_sel` and `tmk_post` pace the engine slightly
  slower than one pixel per period. Only 128 levels has a throughput target.
- Some harness checks are weaker than they look. The phantom sweeps place
  their points from a calibration frame that each test runs first, but the
  ports do not show the phantom steps, so their window rests on an argument
  (one write latency for every burst, at least two cycles a column step, a 16
  by 16 frame) and the sweep puts at least one point, not every cycle, inside
  the steps. The check that no read is outstanding at a normal frame end passes
  with a wide margin. The last new AR or AW after an error or ABORT is checked
  in every test against the specification's 3, 2 and 1 cycles, but only
  `held_error_reads`, `held_error_writes` and `skid_abort_after_start` raise a
  request near the event, and each reaches its limit exactly. A fault that
  ends the frame when the write manager has sent the last burst of either
  plane, instead of both, was caught by no test in a scratch copy, not even by
  `wr_b_late_disparity` and `wr_b_late_confidence`, which hold the last B
  response of one plane about 20,000 cycles. Both planes take their last pixel
  in the same cycle and every earlier burst must be answered before the frame
  can end, so the two conditions can differ for a few cycles at most. This is
  argued, not proved (see the [test plan](doc/test_plan.rst), sections "Not
  covered" and "Frame end after both planes").
- The block raises no AXI request before START, so an AXI handshake in the
  first cycle after reset is only offered by the memory, while the APB access
  in that cycle is made in every test. The split of node rows and output rows
  into bursts is checked against the rules of the specification but not
  predicted. `make netlist-x` simulates four macro shapes with a model
  generated from the 256x32 one, and the proofs take reset at whole clock
  cycles (see the [test plan](doc/test_plan.rst), sections "Not covered",
  "Netlist runs" and "Formal proofs").
- No mutant row has been drawn from `tmk_pkg` yet, so of its shared functions
  only the colour distance is reached (by m043), and the weight lookup and the
  burst-length function by no row. `tools/mutants_draw.py` now offers their
  bodies to future draws (see the [test plan](doc/test_plan.rst), section
  "Mutants").
- `tmk_cwgt` copies the fields between its step structs one by one,
  `tmk_cwgt_hweight` has no valid of its own, `tmk_post_write` relies on its
  packers to offer no burst during an abort, and `tmk_tcache` elaborates only
  at the default cache geometry. The [design document](doc/design.rst)
  explains each in section "Known limits".
- The layout wrappers in `syn/pnr` repeat a few constants of their units (the
  left FIFO depth of `tmk_sel` and the output FIFO stages of `tmk_vagg` and
  `tmk_hagg`). `make lint` checks that every wrapper elaborates against the
  synthesis build, but nothing checks that these constants stay equal to the
  units' own.
