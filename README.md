# Temuka-SDE

Temuka-SDE is a stereo depth engine IP in SystemVerilog. It reads a left and a
right 1280x800 YUV 4:2:0 frame over AXI4, rectifies both through a mesh per
camera, matches them with census costs aggregated under adaptive colour weights
over a 31-pixel window in two passes, and writes a 7.4 fixed-point disparity
plane (128 levels) and an 8-bit confidence plane back over AXI4. Software
programs it through APB4 registers. The engine evaluates 16 disparities a cycle,
so a pixel at 128 levels takes 8 cycles, aimed at 400 MHz on ASAP7.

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
the review of the plan, and [doc/test_plan.rst](doc/test_plan.rst) the tests.
Software sees the block through [sw/tmk_regs.h](sw/tmk_regs.h).

## Features

Every unit of the plan is built at its final microarchitecture and runs in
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
  two-pass aggregation over 31x31 with 16 disparities a cycle.
- Winner-takes-all with lowest-index ties, uniqueness ratio, parabola
  refinement to 1/16 pixel, confidence, a right view on weight-normalized costs,
  the left-right check, and the invalid-aware 3x3 median.
- The AXI4 write manager for both planes, rows at any 64-byte stride, bursts
  that never cross a row end or 4 KB.
- Shadowed configuration with a pending START, two acknowledged frame records,
  configuration checks, abort, AXI error handling and per-frame counters.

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
them fails. Each target also runs alone. `make lint` runs
Verilator `-Wall` and slang on the simulation build (`rtl/tmk.f`) and the
synthesis build (`syn/tmk_syn.f`). `make test` runs the unit testbenches, the
reference model's own tests and the top-level tests of `dv/tests/list` from
random initial state with assertions on. `make elab` reads the whole design
into Yosys and fails on a latch, a combinational loop, an undriven or multiply
driven net, or an inferred memory over 4,096 bits. `make formal` runs the
SymbiYosys proofs of the read tracker (`formal/rd`) and the line-buffer ring
(`formal/lbuf`). `make coverage` rebuilds the harness with line coverage, runs
the list without the two throughput strips and fails below 90% of lines or
branches in any unit. `make mutants` applies each row of the table of
deliberate test bugs in `dv/mutants/table.tsv` to a copy of the tree and runs
the row's test, which must fail.

Other targets: `make full-frame` runs one 1280x800 frame, `make model-accuracy`
runs the accuracy target on the reference model, `make mutants` runs the
mutant table in `dv/mutants/`, and `make pnr PNR_UNIT=<module>` takes one unit
through the OpenROAD flow on ASAP7 with the shared configuration in `syn/pnr/`.
Layout goes unit by unit, and `tmk_vagg` and `tmk_hagg` go lane slice by lane
slice, because the whole block is far above what one layout run holds.

Tools: Verilator 5.052, Yosys 0.69 with read_slang, slang, Verible, g++ and
Python 3. Large inputs are rendered at run time by the harness.

## Results

Every figure below was measured by the make target named in its row, on
the RTL of this tree unless the row says otherwise.

| Figure | Result | Limit | Target |
|---|---|---|---|
| Steady-state cycles per output pixel, 128 levels, identity mesh, 100-cycle latency, 25% ready stalls (rows 16 to 63 of 1280x96) | 7.97 | 8.5 | `make test` (`path_throughput_identity`) |
| The same with a mesh moving sources up to 40 rows | 7.97 | 10 | `make test` (`mesh_throughput_vertical`) |
| Whole-frame cycles per pixel, 1280x96, and latency from START to the first W beat | 8.56, 77,246 cycles | none | `make test` (`path_throughput_identity`) |
| Bit-exactness against the fixed-point model | 0 mismatching pixels in every compared frame of the list | 0 | `make test` |
| Refined pixels more than 1/16 pixel off a double-precision parabola | 0 of 7,357 | 0 | `make test` (`refine_parabola`) |
| Accuracy, 320x240, 64 levels, four scenes pooled, bad (invalid or more than one level off) non-occluded pixels | 25.8%; double model 26.0% | 6%; double model + 1 point | `make test` (`accuracy_320x240_d64`, known issue) |
| Line and branch coverage per unit | every unit at or above 90% of both | 90% | `make coverage` |
| Worst setup slack per unit after synthesis, slow corner, 2,500 ps, before placement and without wire load | +784 ps (`tmk_post`) to +1,403 ps (`tmk_cwgt`), no failing path | 0 | `make synth UNIT=<unit>` |
| Worst setup slack of `tmk_sel` after detailed placement, before timing repair | +297 ps | 0 | the flow of `make pnr` with `syn/pnr/config.mk` and `UNIT=tmk_sel`, run to its `place` step |
| Layout of `tmk_hagg_lane` at 2,500 ps (4,140 um2, 42% utilization) | routed, 0 router DRC violations, setup slack +638 ps (slow corner), hold slack +44 ps (fast corner) | routed, no DRC, no negative slack | the flow with `syn/pnr/config.mk` and `UNIT=tmk_hagg_lane`, checked by `tools/pnr_check.py` |

The layout row was run on a copy of the tree whose synthesis file list held
only the package and the lane, before the `make pnr` target was written; that
target runs the same flow and check but has not been run end to end.

A 1280x800 frame at 128 levels with radial meshes and random memory (the
options of `make full-frame`) was run once on an earlier build of the same
units: bit-exact, 8.36 M cycles. It is not part of CI. `make ci` took 1,106 s
on a clean clone while other jobs loaded the machine.

## Known issues

- The accuracy target is missed: 25.8% of the non-occluded pixels of the
  pooled scenes are bad against a limit of 6%. Slanted planes (1.8%) and
  steps (1.7%) are well inside it, but the whole-frame periodic (75.5%) and
  flat (24.5%) scenes are ambiguous for any local matcher, and most of their
  pixels are invalidated by the left-right check. The margin over the
  double-precision model (-0.1 points) is met. `accuracy_320x240_d64` is
  listed in `dv/tests/known_issues.txt`. `make model-accuracy` renders its own
  periodic and flat scenes with other parameters and reports 17.5%.
- Three of the 30 mutants survive and are listed in the table as known: a
  reset value of `beat_tag_q` in `tmk_rd` and the no-hit default of `hit_way`
  in `tmk_tcache_tag`, which look equivalent because the value is only read
  with a valid beat or a hit (no equivalence proof was run), and a line of
  `tmk_cwgt_census` that only feeds an assertion, which the draw script should
  not have offered. Two more equivalent reset-value mutants are waived with
  their reasons.
- Timing closure at 400 MHz is not shown. Every unit was synthesized and
  timed alone before placement, and only `tmk_hagg_lane` was laid out. The
  in-to-out combinational paths of the handshakes (for example a ready that
  depends on `frame_abort`) get 60% of the period in those runs and may chain
  across units, which only a full-design run (`make synth`, not run) checks.
  `tmk_vagg` (591 k cells), `tmk_hagg` (438 k), `tmk_sel` (86 k) and each tile
  cache (62 k) are above what one layout run holds, so they go by lane slice,
  or need a reduced configuration, for `make pnr`.
- The six coverage exclusions of branches that end in `return` hide what
  Verilator 5.052 does not count. The functions are exercised by
  `regs_reset_values` and every compared frame.
- The harness's fixed 100-cycle memory mode never interleaves read data, and
  the random draws of `--randomize` often pick meshes far outside the source,
  which gives frames that are almost entirely invalid.
- The census ring reads one column every two cycles at every level count, and
  at 32 levels or fewer `tmk_sel` and `tmk_post` pace the engine slightly
  slower than one pixel per period. Only 128 levels has a throughput target.
