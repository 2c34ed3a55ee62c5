=====================
Design review
=====================

The architecture plan was reviewed before any RTL was written, and the
finished RTL was read again later. Each row gives a failing case, its
severity, what changed, and the test or run that covers it.

Plan review
===========

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - At the end of a 1280x800 frame the last column read is column 1279 of
       row 799, so the last 15 outputs never get their horizontal weights and
       the frame never ends. At the start, columns 0 to 14 of row 0 would form
       outputs of a row -1. The census of the last three rows and columns is
       never formed.
     - high
     - ``tmk_lbuf`` and ``tmk_cwgt`` add 15 phantom column steps at the frame
       end, ``tmk_hagg`` drops the 15 row -1 outputs, and the census replicates
       edges. Later units drain on ``frame_last``.
     - Every top-level frame test checks the exact byte count and raster
       order, and ``unit-lbuf`` checks the packet count and the phantoms.
   * - 2
     - Left-right check at 128 levels with ``d1 = 127``: the right disparity of
       ``x - 127`` left the 128-entry ring long before ``x`` is checked.
     - high
     - Final right disparities are a stream of their own into a 256-entry
       history in ``tmk_post``, and a left result waits until its own column
       is final on the right.
     - ``lr_threshold_zero_d128``, ``lr_default_threshold``, the ``full_*``
       tests and ``unit-post``.
   * - 3
     - Line buffer at centre row 100: the writer may fill row 117 into the
       bank of row 85 while the reader still reads it, so a single-port bank
       sees a read and a write in one pixel, which at 16 levels is one cycle.
     - medium
     - Pixel period ``P = max(G, 2)`` with a read slot and a write slot per
       bank, reads first and a short write queue.
     - ``unit-lbuf`` with random stalls at 16 to 128 levels, and
       ``formal-lbuf``.
   * - 4
     - A 320x240 frame with a 1024-byte disparity stride: a 16-beat burst of
       the raster stream carries the end of row 0 and the start of row 1, so
       row 1 lands in the padding of row 0.
     - high
     - Row ``y`` starts at ``base + y * stride``, and no burst crosses a row
       end or a 4 KB boundary.
     - ``path_padded_strides`` and ``path_page_edge_strides`` with the
       memory model's write-once and bounds checks.
   * - 5
     - START with width, height and levels of 0 passes a "multiple of 16"
       check and never ends. A census offset of -4 fits a 3-bit field.
     - high
     - Checks from 16 up, strides of at least one row, census offsets in
       [-3, 3], and reset values that form a legal frame.
     - ``regs_config_checks`` (each field in turn, then a correct frame) and
       ``regs_reset_values``.
   * - 6
     - Abort with ARVALID up and ARREADY low: dropping the VALID breaks AXI,
       and not counting the burst lets its data land in the next frame. The
       same holds for an AW.
     - high
     - A request counts as issued from the cycle its VALID rises. Abort blocks
       only new VALIDs, and a burst with its AW up sends all its W beats.
     - Stability assertions in every unit and in the harness, ``err_*``,
       ``regs_abort_cases``, and the ``unit-post`` aborts with AW up and W
       owed.
   * - 7
     - Reset with reads outstanding and an AW owed 11 W beats: after reset the
       block cannot take the old responses or send the owed beats.
     - high
     - The interconnect port is reset with the block, or software aborts and
       waits for IDLE before reset. The harness drops transactions in flight
       on a port reset and tests both orders.
     - ``reset_port_mid_frame``, ``reset_port_wide_reads`` and
       ``reset_abort_idle_reset``, and an APB read in the first cycle after
       reset in every test.
   * - 8
     - An error in frame N with a START pending: frame N+1 launches at once
       and overwrites the status of N. A second pending START is merged
       silently.
     - medium
     - Two frame records with acknowledge (see case S3 below), and OVERRUN
       for a START while one is pending.
     - ``regs_records_hold``, ``regs_overrun_pending`` and
       ``err_read_decerr_pending``.
   * - 9
     - The right-census window and the horizontal window each exceed what one
       layout run can hold, so ``tmk_vagg`` and ``tmk_hagg`` cannot be laid out
       whole.
     - high
     - The right-census window is split by lane and both units are rows of
       lane slices, laid out slice by slice.
     - ``make pnr`` routes ``tmk_vagg_lane``, the one module
       of all sixteen vertical lanes (the lane index is an input), the
       column-cyclic ``tmk_hagg_lane`` and the total-weight lane of
       ``tmk_hagg`` clean with positive slack at both corners, and
       ``make synth`` maps the full design lane by lane and times it linked
       (README, section "Results"). The logic outside the lanes lies in
       modules of its own (``tmk_vagg_issue``, ``tmk_vagg_out``,
       ``tmk_hagg_slot`` and ``tmk_hagg_out``), and each of them passes
       ``make pnr`` too.
   * - 10
     - ``tmk_sel`` at 8 groups: a pixel holds its cost buffer for about 21
       cycles, so two buffers give 10.5 cycles per pixel.
     - high
     - The second cost is found in the streaming pass, so one group is taken
       every cycle.
     - ``unit-sel`` at full rate with an assertion on input stalls;
       ``path_throughput_identity`` and ``mesh_throughput_vertical``.
   * - 11
     - Every array over 4,096 bits was mapped to single-port macros, including
       windows that need 16 to 32 reads a cycle.
     - medium
     - Only ``tmk_ram_*`` instances become macros, and multi-read windows are
       registers.
     - ``make elab`` fails on an inferred memory over 4,096 bits.
   * - 12
     - Only one throughput strip was measured, so the 10-cycle limit with a
       40-row mesh was never checked.
     - medium
     - Both strips run in CI.
     - ``path_throughput_identity`` and ``mesh_throughput_vertical``.

Second review
=============

A second reading of the plan against the requirements found four more cases.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - With the invalid outside policy, a right mesh that maps output row 0 to
       source row -1 flags the right pixels invalid, but the flag never reaches
       the output. The clamped row looks like the true one, so the left pixel
       finds a match and the left-right check passes on the same costs. A
       disparity is written for a right sample that does not exist.
     - high
     - The output rule marks a pixel invalid when its own left flag or the
       right flag of ``x - d1`` is set, with the left-right check on or off.
       The right flag travels with each final right disparity into the
       history.
     - ``mesh_right_row_outside_lr`` and ``mesh_right_row_outside_nolr``
       (row -1 exactly as in the case), ``mesh_outside_invalid``,
       ``mesh_extreme_invalid`` and ``unit-post``.
   * - S2
     - After an abort or an AXI error the fate of a pending START was open. A
       driver that aborts before a reset could see the next frame launch and
       have reads in flight when it asserts reset.
     - medium
     - ABORT cancels a pending start in every state, and an AXI error keeps
       it. ``STATUS.IDLE`` is set only with no frame, no pending start and
       nothing outstanding.
     - ``regs_abort_cases``, ``reset_abort_idle_reset`` and ``unit-regs``.
   * - S3
     - A pending frame that fails at once (invalid configuration, or DECERR on
       its first mesh read) ended within a microsecond of its predecessor and
       replaced its status before the handler read it.
     - medium
     - Two frame records selected by the sequence number, each with an
       acknowledge bit, and a launch waits while its record is full.
     - ``regs_records_hold`` and ``err_read_decerr_pending``.
   * - S4
     - Throughput measured over a whole 48-row frame includes 18 rows that
       need no input. A front end at 11 cycles per pixel would average 9.8 and
       pass the 10-cycle limit.
     - medium
     - The figure is taken over 48 output rows in the middle of a 96-row frame
       while source rows are still being read.
     - ``path_throughput_identity`` and ``mesh_throughput_vertical``.

RTL review
==========

A reading of the finished RTL against the specification found two more faults,
and the held-abort tests found a third. Each was fixed at the cause, and each
directed case fails on the old RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A frame ends with a START pending, and an ABORT reaches ``CTRL`` in the
       cycle the pending start launches. The ABORT cleared the pending bit but
       the launch went ahead, so the frame ran although software had
       cancelled it.
     - medium
     - The launch is blocked by an ABORT in the same cycle, and the
       specification states the case.
     - ``unit-regs``
   * - R2
     - A subordinate that raises AWREADY only after it sees WVALID, as AXI
       allows. The write manager held WVALID until the AW handshake, so both
       sides waited forever, and not even ABORT could end the frame.
     - high
     - W beats of a burst may go out from the cycle its AW is raised.
     - ``unit-post`` with AWREADY after WVALID and after the last W beat
   * - R3
     - A frame is aborted while a line request waits in the cache's address
       pipeline or in its read skid. The record counted the line when the
       cache took it from its miss queue, so ``REC_MISS_LEFT`` or
       ``REC_MISS_RIGHT`` came out one or two above the lines fetched.
     - low
     - ``tmk_top`` counts a line when ``tmk_rd`` takes the request, because
       ``tmk_rd`` issues every request it takes on AR.
     - ``skid_abort_miss_counters`` and the other ``skid_abort_*`` tests

Specification change
====================

The analysis of the accuracy scenes found two cases that the uniqueness rule
of the specification let through. The rule was changed for the first, and a
second test was added for the other.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - A flat patch wider than the 31-pixel window, with the uniqueness test
       on. Every ``H`` of a pixel inside it is 0, so ``C1 = C2 = 0``, and the
       strict test ``256 C1 > (256 - r) C2`` never fails. The pixel is valid
       at the lowest tied level at every ratio, although nothing tells the
       levels apart.
     - medium
     - The test is off at ``r = 0``. For ``r`` from 1 to 255 it fails when
       ``256 C1 >= (256 - r) C2``, so a tie fails whenever the test is on,
       a tie at 0 included.
     - ``conf_gray_ties``, ``conf_flat_ties``, ``unit-sel``, and mutant m067
       on the comparison in ``tmk_sel_finish``.
   * - U2
     - A patch of repeated texture with the uniqueness test at ratio 1. The
       best cost of a pixel is large and the second, one period away, is a
       few percent higher, so the pixel passes the ratio test and is valid at
       the wrong period. A higher ratio rejects it only by also rejecting
       many correct pixels of low texture.
     - low
     - The margin test fails a pixel when ``512 (C2 - C1) < f Wt`` with ``f``
       in ``UNIQUENESS.FLOOR``. Its reset value 0 (off) was chosen on the
       tuning scene set together with ratio 16 (``UNIQUENESS`` 0x0010), at
       which the accuracy target is met (``make test``,
       ``accuracy_320x240_d64``).
     - ``conf_margin_floor``, ``conf_gray_margin``, the random draws,
       ``unit-sel``, and mutant m068 on the comparison in
       ``tmk_sel_finish``.

Power, size and repeated logic
==============================

A later reading of the RTL looked for power, size and logic written more than
once. The horizontal window moved every stored sum on every group, and the flop
FIFO, the output credits of the two aggregation units, the burst-length rule
and the unit testbench build were each written more than once. Each finding
below was fixed without changing a result. Every unit kept its FIFO depths and
the cycle on which its ready and valid change, so the tests that run through
the changed units stay bit-exact at the same throughput. The top-level tests
named in rows C1 to C3 are ``path_16x16_d16``, ``path_80x48_d48``,
``path_left_edge_d128``, ``path_random_d96``, ``path_back_to_back_reconfig``,
``full_reset_configuration`` and ``path_throughput_identity``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - ``tmk_hagg_lane`` kept the 30 past vertical sums of each group in a
       shift register. Every accepted group moved 30 sums of 16 bits in each
       of the 16 lanes, about 7,700 flops loaded with new data every cycle at
       128 levels, and the total-weight lane did the same once per step. That
       is the clock and data power that a column-based cyclic buffer avoids.
     - medium
     - The window is column-cyclic. A step writes its sums in place at a slot
       pointer and nothing else moves, so a lane loads 16 flops per group. The
       weight codes are rotated into slot order instead, once per step, and
       the 93 bits are shared by all lanes in ``tmk_hagg``. The lane keeps its
       4,578 flops and goes from 24,839 to 24,918 cells and from 3,766 to
       3,792 um2 (``make synth UNIT=tmk_hagg_lane``). The worst setup slack of
       ``tmk_hagg`` after synthesis goes from +1,343 to +1,211 ps, now on the
       path from ``frame_abort_i`` to the rotated codes
       (``make synth UNIT=tmk_hagg``). Power was not measured.
     - ``unit-agg`` (frames wider than the window at 16 to 128 levels, with
       stalls and an abort) and the top-level tests above, with
       ``path_throughput_identity`` still at 7.97 cycles per pixel
       (``make test-top HARNESS_ONLY=path_throughput_identity``), and an
       assertion that the rotated codes belong to the step in process.
   * - C2
     - The total-weight lane of ``tmk_hagg`` was a full lane with storage for
       eight groups, of which it only ever used group 0. Synthesis kept all
       eight, 24,794 cells and 3,770 um2.
     - medium
     - The lane takes the number of groups as a parameter, and the
       total-weight lane holds one, 9,253 cells and 1,300 um2. ``tmk_hagg``
       goes from 437,796 to 426,104 cells and from 66,600 to 65,128 um2
       (``make synth UNIT=tmk_hagg``).
     - ``unit-agg``, which checks ``Wt`` of every output, and the top-level
       tests above.
   * - C3
     - ``tmk_vagg`` and ``tmk_hagg`` each wrote out their own output FIFO, the
       valid bits of their pipeline and a credit counter that issues against
       free FIFO entries, the same logic twice.
     - low
     - Both use ``tmk_credit_fifo``, which keeps the pipeline valid bits, the
       credits and a ``tmk_fifo``, with the assertions in one place.
     - ``unit-agg`` and the top-level tests above, with assertions that every
       credit belongs to exactly one entry in a stage or in the FIFO and that
       no group issues without a free entry.
   * - T1
     - The whole-design timing listed 2,301 combinational paths through more
       than one unit (a path is listed once for each unit it passes), each
       starting at the ``frame_start`` or ``frame_abort`` logic of
       ``tmk_regs``. A read client lowered its request on its flush,
       ``tmk_rd`` granted from the valids of all clients, and ``tmk_vagg``
       passed its flush to its ready, which ``tmk_cwgt`` passed on to
       ``tmk_lbuf``. A per-unit timing run sees none of them.
     - medium
     - ``frame_abort`` leaves ``tmk_regs`` from its own flop, and ``tmk_top``
       places a ``tmk_skid`` on the column packets and on each read-request
       stream.
     - ``make synth`` (no chain left), ``regs_abort_cases``, ``err_read_slverr``,
       ``err_read_decerr_pending``, ``reset_port_mid_frame``,
       ``path_back_to_back_reconfig``, ``full_reset_configuration``,
       ``mesh_radial`` and ``path_throughput_identity``, with assertions in ``tmk_top`` that no
       read is requested between frames or left in a skid at a frame start
   * - F1
     - The same flop FIFO stood in five modules (``tmk_lbuf_fifo``,
       ``tmk_mesh_fifo``, ``tmk_post_fifo``, ``tmk_sel_fifo`` and
       ``tmk_tcache_fifo``) and once inline in ``tmk_remap``, each with its
       own port names and its own checks. The mesh and tile-cache copies
       did not check that the head holds while it waits, and the tile-cache
       copy flagged a push into a full FIFO even with a pop in the same cycle,
       which the mesh, post and selection copies allow. A fix in one copy
       would not have reached the others.
     - low
     - Every instance is a ``tmk_fifo`` of the same depth, and the six copies
       are deleted. Units with a width parameter pass a packed type. Ready
       still comes from ``full_o`` or from the unit's own credit or pending
       counter, as before. ``tmk_fifo`` checks push when full without a pop,
       pop when empty, the count bound and a stable head.
     - ``unit-sel``, ``unit-post``, ``unit-tcache``, ``unit-mesh``,
       ``unit-remap`` and ``unit-lbuf``, which print the same cycle counts
       as before the change, ``formal-lbuf``, ``path_16x16_d16``,
       ``mesh_radial``, ``path_1280x48_d128_random``, ``err_read_slverr``,
       ``full_reset_configuration``, ``path_throughput_identity`` (7.972
       cycles per pixel, ``make test-top``) and mutants m055 to m057 in
       ``tmk_fifo``
   * - F2
     - The mesh fetcher and the write manager each cut a burst of 16-byte
       beats at 16 beats, at the rest of the row and at the 4 KB boundary,
       in two copies of the same comparison chain.
     - low
     - One function, ``tmk_burst_beats`` in ``tmk_pkg``, serves both.
     - ``unit-mesh``, ``unit-post`` and the top-level tests of F1
   * - F3
     - Five ``unit.mk`` files held six near-identical rules that each spelled
       out the Verilator build and the seed runs, and they had drifted
       (``tb_lbuf`` read ``+tb_seed`` where the others read ``+seed``).
     - low
     - One template, ``tmk_unit`` in the Makefile, builds and runs every
       unit testbench from its source list, seeds and extra flags, and
       passes the seed as ``+seed``. The aggregation testbench still has its
       own rule.
     - Every ``unit-*`` target of F1

Repeated code
-------------

The RTL and the unit testbenches were searched for runs of six or more lines
that are the same or of the same shape. Run after the five FIFO modules were
replaced, the RTL search found 225 pairs, of which the 60 largest were
examined, and the testbench search found 35, all of which were examined. Pairs
inside ``tmk_hagg``, ``tmk_vagg`` and their lanes, in the register testbench
and in the aggregation testbench were not examined. No make target repeats
this search, so its counts are those of the tree it ran on.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Pairs
     - Outcome
   * - ``tmk_fifo`` and the output FIFO of ``tmk_remap``
     - Merged (F1).
   * - ``tmk_mesh_fetch`` and ``tmk_post_plane`` burst length
     - Merged (F2).
   * - The ``unit.mk`` files of lbuf, mesh, remap, post, sel and tcache
     - Merged (F3). What is left alike is the list of source files of each
       unit, which is the per-unit input of the template.
   * - Port and parameter lists: ``tmk_post_lr`` and ``tmk_post_median``,
       ``tmk_rd`` and ``tmk_regs``, ``tmk_mesh_camera`` with
       ``tmk_mesh_column``, ``tmk_mesh_fetch`` and ``tmk_mesh_pixel``,
       ``tmk_tcache_data`` and ``tmk_tcache_tag``, ``tmk_lbuf`` and
       ``tmk_rd``, ``tmk_post_delay`` and ``tmk_post_plane``, ``tmk_post``
       and ``tmk_sel_finish``, and the port connections of the testbench
       instances
     - Kept apart. Port lists and connections by name, no logic.
   * - Struct fields and declarations: ``tmk_pkg`` streams and tile-cache
       stages, the local result struct of ``tmk_sel``, and the signal
       declarations of ``tmk_rd``, ``tmk_regs``, ``tmk_tcache*``,
       ``tmk_cwgt*``, ``tmk_lbuf_ring`` and ``tmk_sel*``
     - Kept apart. Each struct is a different stream, and declarations carry
       no logic.
   * - Reset and flush blocks of valid flags and counters (``tmk_regs``,
       ``tmk_sel``, ``tmk_sel_finish``, ``tmk_sel_ring``, ``tmk_cwgt_census``,
       ``tmk_mesh_column`` stages, ``tmk_mesh_pixel``, ``tmk_tcache_data``,
       ``tmk_tcache_tag``, ``tmk_tcache_miss``, ``tmk_post_write``,
       ``tmk_post_median``, ``tmk_post_lr``, ``tmk_post_delay``, ``tmk_rd``,
       ``tmk_remap``)
     - Kept apart. The same reset pattern on different registers.
   * - Valid delay lines of ``tmk_sel_finish``, ``tmk_sel_norm`` and
       ``tmk_sel_tree``
     - Kept apart. Each is one shift register beside its own payload
       pipeline, of a different length, and a shared module would need more
       ports than the lines it saves.
   * - Pending counters of ``tmk_mesh_column`` and ``tmk_mesh_pixel``
     - Kept apart. An up and down counter of three lines counting different
       events.
   * - Raster position counters of ``tmk_lbuf_ring`` (input and commit),
       ``tmk_cwgt_vweight`` and ``tmk_post``
     - Kept apart. Row and column counters of different widths, and the ones
       in ``tmk_cwgt_vweight`` and ``tmk_post`` only feed assertions.
   * - AR fields of ``tmk_rd`` and AW fields of ``tmk_post_write``
     - Kept apart. The two channels are different type parameters, which a
       package function cannot return, and every field is a constant.
   * - Handshake stability assertions of ``tmk_mesh_fetch``,
       ``tmk_mesh_pixel`` and ``tmk_remap``
     - Kept apart. One property per interface, placed at the end of the
       module that drives it.
   * - ``next_buffer`` in ``tmk_mesh_column`` and ``tmk_mesh_fetch``, and
       ``next_pointer`` in ``tmk_fifo``
     - Kept apart. A two-line wrapping increment on a width that each module
       sets, which a package function cannot take as a parameter.
   * - Left and right result checks of ``tb_sel``, left and right drivers of
       ``tb_post``, field checks of ``tb_lbuf``
     - Kept apart. The two streams have different struct types.
   * - ``mismatch`` in ``tb_mesh`` and ``tb_remap``, and the start-up of
       ``tb_post`` and ``tb_sel`` (seed, reset release, pass or fail)
     - Kept apart. Five to six lines that read each testbench's own error
       count and cycle counter.
   * - Random words of ``tb_fakeram7`` and ``tb_ram_check``
     - Kept apart. The width is a parameter of each module.

Line-buffer column registers
============================

The layout of ``tmk_lbuf`` missed setup by 400.6 ps on the path from the
aggregation ring's step row through the 32-bank rotation to ``agg_col_o``.
Both columns of ``tmk_lbuf`` were then registered after their bank selection,
each in a register that is loaded only when it is empty, and the change was
reviewed like the plan. Working the cases through ``tmk_lbuf``,
``tmk_lbuf_ring``, the three parts of ``tmk_cwgt`` and their connection in
``tmk_top`` found no fault in the handshakes, a slower pace at 16 and 32
levels, and a timing margin that only a new layout can confirm.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - Case worked, no fault. At 128 levels with ``tmk_cwgt`` stalled, the
       aggregation column register holds column ``c``, the ring's step
       register holds ``c + 1`` and the ring's next column is ``c + 2``, so
       the writer may fill the oldest bank below ``c + 2``. Further cases: an
       abort or a frame start in the cycle a column loads, the first cycle
       after reset, and the loop through ``tmk_cwgt`` with one more column
       buffered after each ring.
     - none
     - None needed. Both held columns were read before the writer may reach
       them, and a bank keeps its read word until its next read, which waits
       for the ring's step register to empty. An abort or a frame start
       empties the registers in the same cycle as the rings and
       ``tmk_cwgt``, and a frame start never finds a column held. After
       reset both registers are empty and the rings take nothing until a
       frame starts. No wait closes a loop, because the aggregation reader
       waits for words only while the writer is inside its lead of 17 rows,
       and the writer waits only when the reader has every row it needs.
     - ``unit-lbuf`` with both seeds (aborts, a reset in mid-frame,
       back-to-back frames, 16 to 128 levels, random stalls), mutants m026,
       m028, m052 and m053 still killed, and a scratch copy of ``tb_lbuf``
       that aborts after each of 1 to 40 packets at 16 and 128 levels, each
       followed by a checked frame, which met a column load in the abort
       cycle 38 times. No make target repeats the scratch run.
   * - L2
     - A tall frame at 16 or 32 levels (``P = 2``) with no stalls. The pad
       steps now take two cycles each, so a census row takes ``2W + 6``
       cycles against ``2W`` for the aggregation ring, and the engine runs at
       ``2 + 6 / W`` cycles per pixel instead of ``2 + 3 / W``. Over rows 20
       to 395, a 16x400 frame ran at 2.36 cycles per step and a 64x400 frame
       at 2.09 (2.18 and 2.05 before the change). The rule of
       ``unit-lbuf`` that a step takes at most one pixel period without
       stalls runs only on 16-row frames, where every row is written before
       the first aggregation read, so it misses this. It fails on these tall
       frames before the change as well.
     - low
     - None in the RTL. No target applies below 128 levels, and at
       ``W = 1280`` the pace is 2.005 cycles per pixel. At 128 levels the
       census ring needs ``2W + 6`` of the ``8W`` cycles of a row, and a
       pixel still takes 8 cycles. The design document states the pace.
     - The scratch copy of ``tb_lbuf`` of L1, which also ran 16x400 and 64x64
       frames at 128 levels at 8.00 cycles per step. No make target repeats
       it.
   * - L3
     - Timing of the registered path, by count and not run. The path that
       failed now ends at the aggregation column register instead of at
       ``agg_col_o``. With the 2,400.6 ps of the failed layout it gets the
       whole 2,500 ps period less the setup of the flop (15 to 35 ps in the
       slow-corner library) and its load multiplexer. That is a margin of some
       tens of ps before the clock tree, and more if part of the old figure
       was wire to the port. The census path, at about +209 ps to its port,
       gets about +650 ps. The registers add 2,591 flops with asynchronous
       reset and their load multiplexers, about 5,200 cells on the 53,353 of
       the last synthesis of ``tmk_lbuf``, near the 60,000 cells for which the
       integration guide gives 18 GB of layout memory (section "Synthesis and
       layout").
     - none shown
     - None before a new layout. If the margin is too thin, the rotation
       select can come from registers of its own, one per group of banks,
       loaded with the step row plus 17, which takes the adder and part of the
       select fan-out off the path.
     - ``make pnr PNR_UNIT=tmk_lbuf`` on 56664ba with the hand floorplan of
       8bcf001: +205.5 ps setup after placement, +90.2 ps setup at WC and
       +20.0 ps hold at BC after the clock tree, on estimated wires. The run
       was stopped in detailed routing (integration guide, section "Layout
       runs").

Semi-global mode
================

The plan for SGM mode was reviewed in the same way before its RTL was written,
by a reader who had only the requirements and the plan with its section on
semi-global mode. The reader compared the split form of the left-path minimum
with the direct minimum on 300 random rows at 16, 48 and 128 levels with
random ``P1`` and ``P2`` and found it exact, with no ``L`` above ``24 + P2``,
and found that the timing of the left-path loop closes at 8 groups with one or
two cycles of slack. The five faults below were found, and the plan was fixed
as stated.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 13
     - Path memory of path 2 with words of two groups and reads tied to the
       arrival of groups. Pixel ``p`` reads in cycles 0, 2, 4 and 6 and
       writes in 3, 5, 7 and 9. The column of pixel ``p+1`` arrives one cycle
       late (a cache miss, or the 40-row mesh), so ``p+1`` reads its word 1 in
       cycle 9 while ``p`` writes its word 3 there. The single-port macro gets
       two accesses in one cycle and the path vectors are corrupted without a
       sign. An odd delay collides even without a gap.
     - high
     - Every path macro has a fixed read slot and a fixed write slot in
       alternate cycles. Reads fill a short prefetch queue that runs ahead of
       the input in raster order, and writes wait in a short queue for their
       slot. Reading ahead is safe because no write in flight replaces a word
       that a later read needs. Path 1 holds the vector of column ``x`` until
       pixel ``x + 1`` has read column ``x`` of the row above.
     - ``formal-sgm-above-prove``, ``formal-sgm-left-prove`` and
       ``formal-sgm-right-prove`` (unbounded, frames of 2 by 3 pixels at 32
       levels) and ``formal-sgm-sim`` (up to 4 columns and 128 levels), which
       pass. The order assertions of ``tmk_sgm_path`` in ``unit-sgm``, whose
       ``sgm_pixel_gap_*`` frames leave one idle cycle after every pixel and
       whose ``sgm_periodic_gap_*`` and random frames leave other gaps, and in
       the SGM rows of ``dv/tests/list`` (``sgm_mesh_cache_pressure`` and the
       random memory rows among them). The proof reaches two words a column
       only for path 2, in ``formal-sgm-above-words-prove`` outside
       ``make formal``, and wider frames only in simulation.
   * - 14
     - The path memories banked by column parity, which the plan offered as
       an equal option. Path 2 reads column ``x`` for groups 0 to 7 and writes
       column ``x`` a fixed delay later on the same bank, and paths 1 and 3
       put up to 8 reads and 8 writes on one bank within about 8 cycles.
     - medium
     - The option is dropped. The plan keeps the two-group word with fixed
       slots of row 13.
     - As row 13
   * - 15
     - The plan named only ``tmk_vagg``, ``tmk_hagg`` and ``tmk_sgm`` as
       changed by the mode, but the margin test and the right view of
       ``tmk_sel`` change their meaning and ``tmk_regs`` gains the mode and
       the penalties. A test plan built on that sentence would have run
       ``tmk_sel`` in ASW mode only.
     - low
     - ``tmk_sel`` and ``tmk_regs`` are named as changed units. ``tmk_sel``
       itself needs no new logic, because ``tmk_sgm`` gives every pixel a
       total weight of 512, which makes ``Hn = S`` and the margin floor a
       floor in units of ``S``.
     - The SGM rows of ``dv/tests/list`` with the margin test, the
       right view and the left-right check on (``sgm_full_post``,
       ``sgm_gray_uniform``, ``sgm_lr_threshold_zero_d128``,
       ``sgm_reset_configuration``), and ``sgm_mode_switch_b2b`` for
       ``SGM_CTRL`` under a pending START. ``unit-sel`` runs SGM frames with
       path sums from the model and a total weight of 512 beside its ASW
       frames.
   * - 16
     - The timing of the left-path loop was stated for the minimum trees
       only, about 3 cycles, while the chain from the last group of pixel
       ``p-1`` to ``L_0`` of the first group of ``p`` also forms ``A_0``,
       ``C + A_0``, the fold over the groups and the ``M_0`` update, about a
       dozen 8-bit steps.
     - medium
     - Both bounds on ``T`` are stated: the chain within ``T + 1`` cycles,
       and ``T`` at most 6 at 8 groups. ``SgmLeftDelay`` is 6.
     - ``make synth`` of the whole design on 379369f, where ``tmk_sgm``
       has +1,182.6 ps of setup slack at the slow corner with no path
       failing, and ``make pnr PNR_UNIT=tmk_sgm_left``, which passes with
       +339.2 ps. ``sgm_throughput_identity`` and ``sgm_throughput_vertical`` for
       the rate at 128 levels, and the full-rate frames of ``unit-sgm``,
       which fail when a group of the rows after the first waits.
   * - 17
     - The budgets counted four 16-input minimum trees where there are five
       (``M_1``, ``M_2``, ``M_3``, ``X`` and ``Y``), left the minima out of
       the path memory, and left out the flops of ``tmk_sgm`` (about 5 kbit)
       and its ``+P1``, ``C + A`` and ``S`` adders.
     - low
     - The budget rows are corrected: 3.96 Mbit of path memory with its
       minima, five minimum trees, and about 5 kbit of flops.
     - ``make synth`` of the whole design on 379369f: ``tmk_sgm`` has
       87,554 cells and 182,906 um2 with its macros (each upper path 20
       macros of 256x256 and 5 of 256x32). Its flops are about 9.5 kbit in
       the three upper paths alone, against the 5 kbit of the budget, a miss
       that the README lists.

Search offset
=============

The plan for the search offset was reviewed in the same way before its RTL was
written. The reader had the requirements, the plan with its section on the
search offset and, for facts about the block as built, the specification and
the RTL of ``tmk_vagg``, ``tmk_sel``, ``tmk_post`` and ``tmk_regs``. The lane,
slot and rotation formulas of the shifted right window held, as did the
masking of delayed columns from an earlier row or frame, the stages that work
on window indices, the 8.4 code and the depths of ``tmk_post`` for
``x >= o``. The four faults below were found, and the plan was fixed as stated.
The top-level rows named below had not been run when this table was
written.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 18
     - Invalid outside policy with right columns 0 to 19 outside the source,
       at ``o = 32``. Left pixel 100 wins ``d = 92``, so its partner is right
       pixel 8, whose flag is set. But ``IR`` reaches ``tmk_sel`` as side
       information of output pixel ``x`` and was attached to right pixel
       ``x``, while the pixel entering the ring is ``x - o``. The flags land
       32 pixels too far right and the output differs from the model. The
       plan had put the flags into the delay of ``tmk_vagg``, which never reads
       them.
     - high
     - ``IR`` passes through its own delay of ``o`` output steps in
       ``tmk_cwgt_hweight``, so output ``x`` carries ``IR(x - o)``, and no
       flag for ``x < o``. The ``tmk_vagg`` delay holds census codes only.
     - ``unit-lbuf`` frames ``offset_1`` to ``offset_max_width``, whose
       expected packets carry the flag of column ``x - o``, and the assertions
       of the flag delay at the end of ``tmk_cwgt_hweight``. The top-level rows
       ``offset_band_outside_o16``, ``offset_band_outside_o32`` and
       ``offset_band_outside_o128``, with the invalid outside policy, right
       columns 0 to 19 outside the source, and the left-right check on.
   * - 19
     - ``W = 64`` at ``o = 64``: no right pixel ever enters the ring,
       ``tmk_post`` releases nothing, and the frame never ends. ``W = 1280``
       at ``o = 16``: the right stream is 16 results short in every row, the
       pairing by position in ``tmk_post`` drifts by 16 a row, and its delay
       fills near row 8 and stalls the engine.
     - high
     - ``tmk_sel`` emits right pixels ``W - o`` to ``W - 1`` as invalid
       results at the end of their row, so every row has ``W`` right results,
       and no ring entry of a negative right pixel is ever emitted.
       ``tmk_post`` releases left pixel ``x`` once right pixel ``x - o`` is
       final, and at once for ``x < o``.
     - ``unit-sel`` frames ``width_is_offset``, ``width_below_offset``,
       ``width_16_offset_240`` and ``width_one_past_offset`` with the
       testbench's count of unreached right results a row, and ``unit-post``
       frames ``offset_16_wide`` (1280 by 16 at ``o = 16``),
       ``offset_16_rows`` (48 by 96), and ``width_at_offset``,
       ``width_below_offset``, ``width_240_offset_240`` and
       ``width_128_offset_200``, where no pixel has a candidate. ``unit-agg``
       frames ``offset_width_equal`` and ``offset_width_below``. The
       assertions at the end of ``tmk_sel_ring`` and ``tmk_post_lr``. The
       top-level rows ``offset_width_at_offset`` (64 columns at ``o = 64``)
       and ``offset_width_below_offset``, where no pixel has a candidate, and
       ``offset_16_widest_rows`` (1280 by 32 at ``o = 16``).
   * - 20
     - 64 levels at ``o = 160`` pass the check ``o + NDISP <= 256``, but a
       delay of 128 entries reads ``(s - 160) mod 128 = (s - 32) mod 128``,
       so every cost of the frame is taken against the wrong column.
     - high
     - The delay has 256 entries, on three 256x256 macros, and ``o`` runs to
       ``256 - NDISP``.
     - ``unit-agg`` frames ``offset240_16`` and ``offset160_64`` and the
       ``offset_random*`` frames, with the assertion of ``tmk_vagg_delay``
       that step ``s`` gets the codes of step ``s - o``. The flag delay of
       ``tmk_cwgt_hweight`` also has 256 entries and runs in ``unit-lbuf`` at
       ``offset_160`` (64 levels) and ``offset_240`` (16 levels).
       ``unit-regs`` checks 12 on both sides of its limit at 16, 64 and 128
       levels. The top-level rows ``offset_240_d16`` and ``offset_160_d64``.
   * - 21
     - A delay of 128 entries at ``o = 128`` reads and writes the same entry
       in one period. Written first, as ``o = 0`` would need, the entry
       returns column ``xc`` in place of ``xc - 128``, and the whole frame
       comes out 128 levels off.
     - medium
     - With 256 entries no legal ``o > 0`` reaches the entry being written.
       ``o = 0`` bypasses the delay, and otherwise the read of a period comes
       before its write.
     - ``unit-agg`` frames at ``o`` = 0, 1, 2, 15, 16, 17, 127 and 128 at
       128 and 16 levels (``offset0_g8`` to ``offset128_g1``), at full rate
       (``offset_full_rate``, ``offset_full_rate_top``,
       ``offset_full_rate_16``), and after a restart and an abort, with the
       assertions of ``tmk_vagg_delay`` that a read never returns the entry of
       its own step, that step ``s`` gets the codes of step ``s - o``, and
       that the codes go through unchanged at ``o = 0``. The flag delay keeps
       the same rule and runs in ``unit-lbuf`` at ``offset_1``, ``offset_2``,
       ``offset_0_after``, ``offset_127``, ``offset_128`` and ``offset_240``,
       with an assertion that the flag goes through unchanged at ``o = 0``.
       ``formal-vagg-prove`` proves the delay at 8 entries for every offset
       from 0 to 7, half the depth included, and ``formal-vagg-sim`` runs the
       same checks at the shipping 256 entries. The top-level rows
       ``offset_0_d128`` to ``offset_128_d128`` (``o`` = 0, 1, 2, 15, 16, 17,
       127 and 128) and ``offset_240_d16``.
