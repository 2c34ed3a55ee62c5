=============================
Temuka-SDE 1.0 release notes
=============================

Temuka-SDE is a stereo depth engine for one camera pair. It reads a left and a
right YUV 4:2:0 frame of up to 1280 by 800 pixels over AXI4, rectifies both
through a mesh per camera, and matches them with census costs aggregated under
adaptive colour weights over a 31 by 31 window. It writes a 7.4 fixed-point
disparity plane of 128 levels and an 8-bit confidence plane back over AXI4.
Software drives it through APB4 registers and one level interrupt. The engine
evaluates 16 disparities a cycle and is aimed at 400 MHz on ASAP7. The
interface specification defines the block, and the integration guide says how
an SoC places it.

Version 1.0 contains every unit at its final microarchitecture, and its ``ID``
register reads 0x544D4B10. These notes describe a release candidate, because
two sign-off checks are not met yet: the accuracy target and the layout of
``tmk_tcache``, ``tmk_lbuf``, ``tmk_cwgt`` and ``tmk_post``.

Tested configurations
=====================

Every top-level test of ``dv/tests/list`` starts the block from random initial
state with assertions on and compares every output pixel of every frame that
ends without an error cause with the fixed-point reference model. ``make
test`` runs them with the unit testbenches.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Item
     - Tested
   * - Frames and levels
     - 16 by 16 to 1280 by 96 and 16 by 800 in the list, among them 320 by
       240, 512 by 32 and 1280 by 16, and 16 to 192 by 16 to 64 in the random
       draws, at every multiple of 16 levels from 16 to 128. One 1280 by 800
       frame runs outside CI.
   * - Meshes
     - Identity, radial lens, vertical shift of up to 40 rows, the identity
       moved up one row, or up one row and left one column, and meshes near
       and far outside the source under both outside policies
   * - Memory
     - Ideal, random latency of 1 to 160 cycles with 30% READY drops, and a
       fixed 100-cycle latency with 25% READY drops, read data reordered and
       interleaved across IDs in the last two, and AWREADY after WVALID in one
       test. B responses at least 10,000 cycles late, long periodic holds of
       AWREADY, WREADY and B, and R withheld for 3,000 cycles in mid-frame.
       Smallest and padded strides, and bases 64 to 192 bytes below a 4 KB
       boundary.
   * - Matching
     - The default and random census patterns of 1 to 24 points, the default
       and random weight tables, a table whose neighbouring entries all differ
       (also with weight 0 at distance 0), distance shifts 0 to 7, and random
       left chroma that reaches colour distances beyond the table
   * - Selection and output
     - Refinement on and off, uniqueness ratios and margin floors 0 to 255,
       confidence gains 0 to 7, the left-right check off and at thresholds 0 to 3, and the median
       on and off
   * - Scenes
     - Slanted planes, steps, repeated texture, flat patches, a uniform gray
       frame and a mixed scene
   * - Control
     - Back-to-back frames with a new size, range and scene, held records,
       overrun, 27 failing configurations, aborts at many points of a frame
       with reads held and with AW waiting or W beats owed, SLVERR and DECERR
       on R and B, EXOKAY on B, write errors on the confidence plane, on the
       last B and twice in one frame, reset in mid-frame with the port (also
       part way through a write burst and with B responses owed), reset after
       ABORT and IDLE, and aborts and resets at 17 points of a frame's last
       400 cycles, which cover its 15 phantom column steps, each followed by a
       correct frame
   * - Unit testbenches
     - ``tmk_tcache`` with ``tmk_rd``, ``tmk_mesh``, ``tmk_remap``, ``tmk_lbuf``
       with ``tmk_cwgt``, ``tmk_vagg`` with ``tmk_hagg``, ``tmk_sel``,
       ``tmk_post``, ``tmk_regs`` and the RAM wrapper

Results
=======

The limits are the specification's. Every figure is the README's, measured by
the make target in the last column on the RTL of this tree unless that column
names an earlier one.

.. list-table::
   :header-rows: 1
   :widths: 34 16 28 22

   * - Figure
     - Limit
     - Result
     - Measured by
   * - Steady-state cycles per pixel at 128 levels, identity mesh, 100-cycle
       latency, 25% READY stalls
     - 8.5
     - 7.97
     - ``make test`` (``path_throughput_identity``)
   * - The same with a mesh moving sources up to 40 rows
     - 10
     - 7.97
     - ``make test`` (``mesh_throughput_vertical``)
   * - Pixels differing from the fixed-point model
     - 0
     - 0 in every compared frame
     - ``make test``
   * - Refined pixels more than 1/16 pixel off a double-precision parabola
     - 0
     - 0 of 7,357
     - ``make test`` (``refine_parabola``)
   * - Valid non-occluded pixels more than one level off, 320 by 240, 64
       levels, pooled, reset settings
     - 6%
     - 6.57%, missed after two attempts
     - ``make test`` (``accuracy_320x240_d64``)
   * - Bad rate and invalid share above the double model's (6.89% and 19.13%)
     - 1 point each
     - -0.32 and +0.22 points
     - ``make test`` (``accuracy_320x240_d64``)
   * - One 1280 by 800 frame at 128 levels, radial meshes, random memory
     - 0 differing pixels, 30 frames per second at 400 MHz
     - 0 of 1,024,000, 8.07 cycles a pixel, 48.4 frames per second
     - ``make full-frame``
   * - Lines and branches reached per unit
     - 90%
     - 100% of lines, 100% of branches but 98.5% in ``tmk_cwgt``
     - ``make coverage``
   * - Cover bins of the test plan
     - every bin
     - 30 of 30
     - ``make coverage``
   * - Proofs
     - every property proved
     - read tracker at sixteen IDs, line-buffer ring at two small sizes, five
       mutants equivalent, all unbounded
     - ``make formal``
   * - Mutant table
     - every run row killed or proved, at most 2 waived
     - 54 rows, 39 killed, 5 proved, 0 waived, 10 removed
     - ``make mutants``
   * - Whole design with the RAM macros, slow corner at 2,500 ps, no placement
     - no negative slack, no combinational path through two units
     - 1,441,772 cells, 455,912 um2, +967.8 ps, 0 paths
     - ``make synth``
   * - Layout of each unit at 2,500 ps
     - every net routed, no DRC violation, no negative setup or hold slack
     - met by 10 units, lanes and parts (``tmk_regs`` and ``tmk_sel_finish``
       on this tree), and of the last four units by
       ``tmk_cwgt_census``, ``tmk_post_lr``, ``tmk_post_median`` (second
       attempt), ``tmk_post_write``, ``tmk_tcache_data`` and
       ``tmk_tcache_miss``. The other parts of ``tmk_tcache``, ``tmk_cwgt``
       and ``tmk_post``, and ``tmk_lbuf``, have no layout
     - ``make pnr PNR_UNIT=<unit>``, figures and trees in the README
   * - Synthesized netlist out of reset from an unknown state in Icarus
     - every control output known
     - 8 of 8, aggregation lanes left unknown
     - ``make netlist-x``
   * - Synthesized netlist in one top-level test
     - pass
     - ``path_16x16_d16`` and ``full_radial_random_census`` pass on the whole
       netlist
     - ``make netlist-test``

Known issues
============

The README's known issues give the reason and the figures of each line below.

* The accuracy limit is missed after two attempts (6.57% against 6%), and
  ``accuracy_320x240_d64`` is a listed known issue. The reset value of
  ``UNIQUENESS`` was chosen on a tuning scene set, which meets the limit at
  every setting of its grid, and the miss does not come from quantization.
* Parts of ``tmk_tcache``, ``tmk_cwgt`` and ``tmk_post`` have no layout yet,
  and ``tmk_lbuf`` has none because it is above 40,000 cells, no parameter
  shrinks it, and its routing can run only alone on this machine. The
  whole-block layout area is therefore not formed.
* The whole-design timing has no placement, checks no hold and resizes no
  gate, and its search stops at 2,000 paths for one pair of unit pins.
* The top-level test of the netlist runs in Verilator, with no X propagation
  and no timing, and a mismatch in it is not traced to one part.
* The reset check of the netlist leaves the aggregation lanes unknown and
  tries one idle input pattern.
* A frame start relies on an empty read path, which the read-request skids
  leave after an abort. This is checked in every test but not proved.
* The line-buffer ring is proved at two small sizes only, and the read tracker
  proof leaves out the arbitration order between clients.
* Two mutant equivalences are proved at a reduced size, and m065 is killed only
  by a configuration assertion.
* One branch of ``tmk_cwgt_census`` is not reached, and ``make coverage`` leaves
  out the two throughput strips.
* The burst and miss counters are compared only for frames that are not back
  to back, and requests that meet in one cycle of the sequencer are tested in
  ``unit-regs`` only.
* The column-cyclic horizontal window does not make the lane smaller, and power
  was not measured.
* Some new harness checks are weaker than they look: the phantom-step sweeps
  depend on the measured frame timeline, the check for reads outstanding at a
  normal frame end passes with a wide margin, and EXOKAY is not counted by the
  error cover bins. Lines of ``tmk_pkg`` are never drawn as mutants.
* At 32 levels or fewer ``tmk_sel`` and ``tmk_post`` pace the engine slightly
  slower than one pixel per period. Only 128 levels has a throughput target.
