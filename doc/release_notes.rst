=============================
Temuka-SDE 1.0 release notes
=============================

Temuka-SDE is a stereo depth engine for one camera pair. It reads a left and a
right YUV 4:2:0 frame of up to 1280 by 800 pixels over AXI4, rectifies both
through a mesh per camera, matches them with census costs aggregated under
adaptive colour weights over a 31 by 31 window, and writes a 7.4 fixed-point
disparity plane of 128 levels and an 8-bit confidence plane. Software drives it
through APB4 registers and one level interrupt. The engine evaluates 16
disparities a cycle and is aimed at 400 MHz on ASAP7. Version 1.0 (``ID``
0x544D4B10) contains every unit at its final microarchitecture. It is a
release candidate, because the layout check is not met for one part of the
block: ``tmk_lbuf`` misses hold at the fast corner by 85.5 ps after five
attempts. Every other unit, lane and part passes its layout.

The sign-off runs measured the RTL of this tree on three commits whose
``rtl`` and ``syn`` folders are the same as this tree's: ``make synth``,
``make netlist-x``, ``make netlist-test`` and the layouts of
``tmk_top_packet_skid``, ``tmk_tcache_fifo``, ``tmk_tcache_data`` and
``tmk_tcache_miss`` on be8f5de, and ``make full-frame`` on 7d2d50a.
``.ci/run`` on e506a58 passed every stage but coverage, whose report failed on
instance paths that Verilator joins with a wildcard. The fixed report passes
on that run's data. The landing CI of 7ac69c5, a clean clone with an empty
HOME, then passed every stage of ``.ci/run`` in 873 s (README, section
"Results").

Tested configurations
=====================

Every top-level test starts from random initial state with assertions on, and
every frame that ends without an error cause is compared pixel by pixel with
the fixed-point reference model. The tests cover frames of 16 by 16 to 1280 by
96 and 16 by 800 (one 1280 by 800 frame outside CI) at every multiple of 16
levels from 16 to 128, identity, radial, shifted and outside meshes, and memory
with random latency of 1 to 160 cycles, READY drops and read data reordered and
interleaved across IDs, read data held up to 1,000 cycles with all 16 read IDs
in flight, as well as random census patterns and weight tables,
uniqueness ratios and margin floors of 0 to 255, back-to-back frames, aborts,
AXI errors and resets in mid-frame (test plan, section "Tests").

Results
=======

The limits are the specification's. The README gives the conditions of each
figure and the RTL of each layout run (section "Results").

.. csv-table::
   :header: "Figure", "Limit", "Result", "Measured by"
   :widths: 34, 20, 26, 20

   "Steady-state cycles per pixel, 128 levels, identity mesh", "8.5", "7.97", "``make
   test`` (``path_throughput_identity``)"
   "The same with a mesh moving sources up to 40 rows", "10", "7.97", "``make test``
   (``mesh_throughput_vertical``)"
   "Pixels differing from the fixed-point model", "0", "0 in every compared frame", "``make test``"
   "Refined pixels more than 1/16 pixel off a double-precision parabola", "0", "0 of
   7,357", "``make test`` (``refine_parabola``)"
   "Valid non-occluded pixels more than one level off, 320 by 240, 64 levels, pooled,
   reset settings", "6%", "5.26%", "``make test`` (``accuracy_320x240_d64``)"
   "Bad rate and invalid share above the double model's (5.40% and 21.50%)", "1 point
   each", "-0.14 and +0.02 points", "``make test`` (``accuracy_320x240_d64``)"
   "One 1280 by 800 frame at 128 levels, reset settings, radial meshes, random
   memory", "0 differing pixels, 30 frames per second at 400 MHz", "0 of 1,024,000,
   8.07 cycles a pixel, 48.4 frames per second", "``make full-frame``"
   "Lines and branches reached per unit", "90%", "100% of lines and of branches", "``make coverage``"
   "Cover bins of the test plan", "every bin", "34 of 34", "``make coverage``"
   "Proofs", "every property proved", "read tracker at sixteen IDs, line-buffer ring at
   three small sizes and its frame bound at the aggregation ring's size, nine
   mutants (one at a reduced size) and the frame-end fault equivalent, all
   unbounded", "``make formal``"
   "Mutant table", "every run row killed or proved, at most 2 waived", "58 rows, 43
   killed, 9 proved, 0 waived, 6 removed with their lines", "``make mutants``,
   ``make formal``"
   "Whole design with the RAM macros, slow corner at 2,500 ps, no placement", "no
   negative slack, no combinational path through two units", "1,449,516 cells, 457,219
   um2, +967.8 ps, 0 paths", "``make synth`` (be8f5de)"
   "Layout of each unit at 2,500 ps", "every net routed, no DRC violation, no negative
   setup or hold slack", "met by every unit, lane and part but one.
   ``tmk_lbuf`` missed in five attempts. The fourth routed with 0 violations and
   +244.4 ps of setup slack at WC, and missed hold at BC by 85.5 ps", "``make
   pnr PNR_UNIT=<unit>``"
   "Synthesized netlist leaving reset from an unknown state in Icarus", "every control
   output known", "8 of 8, aggregation lanes left unknown", "``make netlist-x``
   (be8f5de)"
   "Synthesized netlist in one top-level test", "pass", "``path_16x16_d16``
   passes", "``make netlist-test`` (be8f5de)"
   "Lint and elaboration", "no warning without a written reason, no latch, loop,
   undriven or multiply driven net", "pass", "``make lint``, ``make elab``"

Known issues
============

The README lists each known issue with its reason and where it is described
(section "Known issues"). In short:

* Layout. ``tmk_lbuf`` misses the layout check after five attempts, the best
  routed with 0 DRC violations and +244.4 ps of setup slack but 85.5 ps short
  of hold at BC, and a hold margin of 150 ps at the clock tree did not close
  it. The whole-block area of 489,187.6 um2 for one instance holds that
  layout. Nineteen passing layouts ran on earlier trees and are carried by
  identical or equivalent synthesis (``make layout-carry``), and the
  whole-design timing has no placement or hold check.
* Netlist runs. The netlist test has no X propagation or timing, and the reset
  check leaves the aggregation lanes unknown to fit in memory.
* Proofs. The line-buffer ring is proved at small sizes only, apart from the
  aggregation ring's frame bound, the cover searches are bounded, the
  read-tracker proof rests on assumptions, and a frame start relies on an
  empty read path, which is checked but not proved.
* Mutants. Four equivalences hold only at a reduced size, for synthesis or at
  the shipping parameters, m065 is killed only by an assertion, two package
  lines have no row, and the seed of the five ``tmk_regs`` rows was chosen.
* Tests. Coverage excludes nine points and the throughput strips, lint waives
  six rules, each with its reason, the strips run with the left-right check,
  the median and the uniqueness test off, tile-cache line fetches are not
  predicted, some harness checks are weaker than they look, and the first
  cycle after reset sees no AXI request from the block.
* Design. At 32 levels or fewer the engine runs slightly slower than one pixel
  per period (no target applies there), the column-cyclic window leaves its
  lane no smaller and its power was not measured, ``tmk_cwgt``,
  ``tmk_post_write`` and ``tmk_tcache`` rely on rules that only lint, an
  assertion or elaboration enforces, and ``tmk_cwgt_hweight`` has no valid of
  its own.
* Accuracy. The 6% limit counts only valid pixels, as the specification
  defines it, and a count with invalid pixels would miss it.

After 1.0
=========

The tree after 1.0 adds SGM mode (``SGM_CTRL``, the unit ``tmk_sgm``) and the
search offset (``SEARCH_OFFSET``), and reports ``ID`` 0x544D4B12. These notes
describe release 1.0 only, and the README gives the figures of both features
and what of their sign-off is still open.
