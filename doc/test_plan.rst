==============================
Temuka-SDE top-level test plan
==============================

The top-level tests run ``tmk_top`` in Verilator inside ``dv/harness/tmk_tb.sv``,
a wrapper that gives the packed APB and AXI structs flat ports. A C++ harness
drives the APB port, serves the AXI port from a memory model, checks every
transfer on both ports, and compares the output planes with the fixed-point
reference model in ``dv/model``. Expected values come only from that model and
from the interface specification, never from the RTL. The RTL has no test taps,
so everything below is observed at the ports and in memory.

Every test renders its own scenes with the model's renderer, stores the source
planes and meshes in memory, programs the registers, writes ``CTRL.START`` and
waits for ``irq_o`` (``INT_ENABLE.DONE`` is set in every frame test). It then
reads the frame record, acknowledges it as a driver must, and checks memory.
The design starts from random state (``--x-initial unique``, the random reset
value mode and a seed derived from the test seed) with assertions on. The first
APB access of every test is a read of ``ID`` in the first cycle after reset.

Running the tests
=================

``make test-top`` builds the harness once into ``build/harness`` and runs
``dv/tests/list``. Each line names a test, the features it needs and its
options. A test that needs a feature missing from ``dv/tests/features.txt`` is
reported as not run, never as a pass, and fails the list run, because a check
that cannot run has checked nothing. A test listed in
``dv/tests/known_issues.txt`` still runs and is reported, but its failure does
not fail the target. The log of each test is in ``build/harness/logs``.
``make full-frame`` runs one 1280 by 800 frame outside CI.

One test can be run by hand, for example::

    build/harness/tmk_harness --name try --width 64 --height 48 --ndisp 32 \
        --scene steps --memory random --seed 5 --set POST_CTRL=0

.. list-table::
   :header-rows: 1

   * - Option
     - Meaning
   * - ``--scenario``
     - ``frame`` (default), ``errors``, ``reset``, ``regs``, ``config``, ``abort``, ``overrun``, ``records``, ``held-abort``
   * - ``--width``, ``--height``, ``--ndisp``
     - Frame size and disparity levels, also the renderer's disparity range
   * - ``--scene``
     - Scene kind, or a comma list with one kind per frame
   * - ``--chroma``
     - ``rendered`` (default) or ``random``, which replaces the left chroma plane by random bytes (see `Weight checks`_)
   * - ``--left-mesh``, ``--right-mesh``, ``--shift``
     - Mesh kind per camera and the vertical mesh's shift in rows. Besides the model's kinds the harness builds ``rowup`` (the identity moved up by one source row), ``upleft`` (moved up by one row and left by one column, so output row 0 and column 0 lie outside), ``fan`` (the identity down to the middle node row, then a vertical shear of 120 source rows per node column, see `Reads at the limit and at the frame end`_) and ``band`` (the identity moved left by ``--band`` columns, see `Search offset`_)
   * - ``--disparity-base``
     - Levels added to every true disparity of the rendered scenes (see `Search offset`_)
   * - ``--memory``
     - ``ideal``, ``random`` or ``fixed`` (see below)
   * - ``--layout``
     - ``plain`` (smallest strides), ``padded`` (strides 64 to 256 bytes longer) or ``page`` (padded, every base 64 to 192 bytes below a 4 KB boundary)
   * - ``--frames``, ``--back-to-back``, ``--vary``, ``--randomize``
     - Number of frames, the next START written while a frame runs, a new size, range and scene for each frame, or everything drawn from the seed
   * - ``--close-delay``
     - Cycles from each rise of ``irq_o`` to the point where the memory model closes the ended frame's count (0 by default), so that the next frame's first requests come before the close. The check that nothing of the ended frame is open is then made at the close rather than at the rise, which is why only one test sets it
   * - ``--error``
     - ``rd`` or ``wr``, ``slverr``, ``decerr`` or ``exokay``, on the first burst touching row ``H/2`` of the left luma or disparity plane, or ``:row=R`` or ``:burst=N`` (the N-th burst of that direction), or for writes ``:last`` (the burst whose last beat completes both output planes) and ``:conf`` (row ``R`` of the confidence plane instead of the disparity plane)
   * - ``--pending``
     - With ``--error``, the next frame's START is pending when the error hits
   * - ``--reset-order``, ``--reset-at``
     - ``port`` or ``abort`` for the reset scenario, and the points of its resets in the syntax of the held-abort rounds (see `Aborts and resets at the frame end`_). Without ``--reset-at`` one reset follows half of the frame's write beats
   * - ``--reset-when``
     - What the reset or the ABORT of the reset scenario must meet: ``w-owed`` (an accepted AW owed W beats), ``w-mid-burst`` (part of a burst's W beats stored), ``b-owed`` (B responses owed) or ``aw-waiting`` (AWVALID waiting), held by the memory until then
   * - ``--b-latency``, ``--hold-pattern``
     - Cycles added to every B response, and a repeating hold of AWREADY, WREADY or B, or a long hold of one output plane's last B response (see `Memory model`_)
   * - ``--r-latency``
     - Cycles added to the latency of every read burst, so that the block runs out of read IDs (see `Memory model`_)
   * - ``--stop-at-read-limit``
     - Every R error, B error or ABORT that stops the requests must come while all 16 read IDs are in flight (see `Reads at the limit and at the frame end`_)
   * - ``--starve-at``
     - ``ROW:CYCLES``, R withheld for that many cycles once the write beats reach output row ``ROW``, so that the engine runs dry. At the end of the stretch no W beat may have moved for 1,000 cycles (or the engine did not run dry and the test fails), and then no accepted or waiting AW may be owed W beats, because an AW is raised only once its burst is buffered
   * - ``--set``
     - A register value (``POST_CTRL=2``), a comma list with one value per frame (``WEIGHT_SHIFT=0,4,7``, repeated when the frames outnumber it), or ``CENSUS=random`` and ``WEIGHTS=random``
   * - ``--compare``
     - ``all`` (disparity, validity and confidence), ``disp`` (disparity and validity) or ``none``
   * - ``--limit``, ``--accuracy``, ``--refine-check``
     - Throughput limit in cycles per pixel, the accuracy target, the refinement target
   * - ``--expect-invalid-row``, ``--expect-gray``, ``--expect-unique``
     - Checks of the output against the specification beside the model comparison (see `Uniqueness and margin checks`_ for the last two)
   * - ``--expect-weights``
     - The colour distances that each frame must look up in both passes (see `Weight checks`_)
   * - ``--aborts``
     - The rounds of the ``held-abort`` scenario (see `Aborts with held reads`_)
   * - ``--seed``, ``--timeout``
     - Test seed, and a cycle limit replacing the default per frame

CI and sign-off targets
=======================

``make ci`` is the test command, and ``.ci/run`` calls it after installing
what it needs. It runs ``lint``, ``elab``, ``formal``, ``test``, ``coverage``
and ``mutants`` side by side and fails if any of them fails. Each target also
runs alone.

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
   * - ``make lint``
     - Verilator ``-Wall`` and slang on the simulation build (``rtl/tmk.f``)
       and the synthesis build (``syn/tmk_syn.f``), and ``make pnr-params``,
       which elaborates each unit of the layout configuration alone with the
       parameters that the flow gives it and fails unless every parameter
       equals that of the instance of ``tmk_top`` that the unit stands for
   * - ``make test``
     - The unit testbenches, the reference model's own tests and the
       top-level tests of ``dv/tests/list``, from random initial state with
       assertions on
   * - ``make elab``
     - Yosys reads the whole design and fails on a latch, a combinational
       loop, an undriven or multiply driven net, or an inferred memory over
       4,096 bits
   * - ``make formal``
     - The SymbiYosys proofs of the read tracker (``formal/rd``), of the
       line-buffer ring (``formal/lbuf``), of the access order of the SGM
       path memories (``formal/sgm``) and of the right-column delay
       (``formal/vagg``), each with a Verilator run of the
       same checks as concurrent assertions, the equivalence proofs of the
       mutants that survive their tests and of the frame-end fault of `Frame
       end after both planes`_ (``formal/equiv``). Every proof is
       unbounded (only the cover searches are bounded), and an undecided proof
       fails (see `Formal proofs`_).
   * - ``make coverage``
     - Rebuilds the harness with line and functional coverage and runs the
       list without the two throughput strips. It fails below 90% of lines or
       branches in any unit and when a cover bin of
       ``dv/coverage/cover_bins.txt`` is empty (see `Line and branch
       coverage`_).
   * - ``make mutants``
     - Applies each row of the table of deliberate test bugs in
       ``dv/mutants/table.tsv`` to a copy of the tree and runs the row's test,
       which must fail (see `Mutants`_)

``make lint`` waives unused signals, unused package parameters, the reset that
assertions read in ``disable iff``, the unused and undriven ports of the macro
stubs that the synthesis build reads and their sharing of one file, and
identity casts in parameterized code. Each waiver sits in
``rtl/lint_waivers.vlt``, in ``rtl/lint_slang.f`` or at its line in the RTL,
with its reason beside it.

The README gives the stage times of the latest ``.ci/run`` (section
"Results").

The stages share the cores, so the run takes about their processor time over
the number of cores, and each stage starts its longest work first so that
none of it is left to run alone at the end. ``make formal`` starts the
census-ring proof first and runs at a higher priority than the other stages.
``make test`` and ``make coverage`` start the accuracy test, the two
throughput strips and the longest random draws first, and ``make mutants``
runs six rows at a time, the rows of ``unit-lbuf`` and ``unit-sel`` first,
because their testbenches take longest to build. The unit testbenches are
compiled at ``-Og``, which builds most of them in half the time of ``-O1`` or
``-Os`` because their C++ is mostly testbench tasks inlined at every call, and
``make mutants`` builds one testbench for each row. The ring proofs keep abc
pdr, which was the fastest engine that proves the census ring on its own and
on one core (606 s of processor time in ``make formal-lbuf-census-prove``,
against 728 s with ``dc2`` and ``scorr`` before pdr). k-induction in smtbmc
failed there at depth 100 with yices and bitwuzla, and boolector was slower,
because gaps in the input let an unreachable state last for as many steps as
the induction looks back. The ring covers use boolector, which reaches the
same steps as yices in half the time or less.

The targets below run outside CI. ``make synth`` and ``make pnr`` are
described in the integration guide, section "Synthesis and layout".

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
   * - ``make full-frame``, ``make full-frame-sgm``
     - One 1280 by 800 frame, in ASW mode and in SGM mode at the reset
       penalties (P1 = 0, P2 = 2)
   * - ``make model-accuracy``
     - The accuracy measurement on the reference models (see `Targets`_)
   * - ``make model-tuning``
     - The sweep of the uniqueness ratio and the margin floor on the tuning
       scene set from which the reset value of ``UNIQUENESS`` was chosen
   * - ``make model-accuracy-sgm``
     - The accuracy measurement of the fixed-point model in SGM mode (see
       `SGM penalties`_)
   * - ``make model-tuning-sgm``
     - The sweep of P1 and P2 on the tuning scene set from which their reset
       values were chosen
   * - ``make netlist-x``, ``make netlist-test``
     - The linked netlist of ``make synth`` leaving reset in Icarus, and in
       top-level tests (see `Netlist runs`_)

Memory model
============

The memory is a sparse byte array. A byte that was never written reads as a
hash of its address, so the padding beyond a row and the bytes after the last
mesh node are never zero by chance. The AXI side serves any number of read IDs
and queues writes in AW order, matching W beats that arrive before their AW.

Frames alternate between two address regions, so two consecutive frames never
share an address, and a test that queues a frame whose planes meet those of the
frame before fails. The memory gives every AR and AW to the frame whose read
windows or output rows hold its address, and every R beat and B response to the
frame of its request. The first request of a queued frame moves the port to
that frame. At that moment nothing of the frame before may be outstanding,
because a frame launches only after its predecessor has ended. The rise of
``irq_o`` then closes the older frame's count, or ``--close-delay`` cycles after
the rise. A frame that issues its first reads before the frame before it is
closed is therefore counted exactly, and back-to-back tests print how many of
their frames did and how soon after the interrupt the first request came.

.. list-table::
   :header-rows: 1

   * - Mode
     - Latency per burst
     - READY
     - R and B
   * - ``ideal``
     - 1 cycle
     - always high
     - oldest burst first, no gaps
   * - ``random``
     - uniform 1 to 160 cycles
     - each READY low with probability 0.3
     - random ready burst per beat (reordering and interleaving across IDs), gaps with probability 0.2
   * - ``fixed``
     - 100 cycles
     - each READY low with probability 0.25
     - random ready burst per beat (reordering and interleaving across IDs), no gaps

In the ``random`` and ``fixed`` modes the memory picks one of the bursts whose
latency has passed for every R beat, so beats of different IDs interleave and a
younger burst can complete first. The ``fixed`` mode keeps the throughput
strips comparable from run to run. A beat counts as interleaved when its ID
differs from the previous beat's while that earlier burst is still unfinished.

Errors are injected by address range, by burst count or on the frame's last
write burst, once per rule. EXOKAY can be injected as well as SLVERR and
DECERR. A read
error is given on every beat of the burst, a write error on its B response. The
port reset drops every transaction in flight. Every READY is high in the first
cycle after a port reset.

A test can also hold ARREADY, AWREADY or WREADY low, raise no new R beat, or
raise no new B response for a stretch of its own choosing, on top of any mode. A beat already
on R or B stays until it is taken.

With ``--b-latency N`` every B response comes at least N cycles after the last
W beat of its burst, so a frame ends with many write bursts open. With
``--hold-pattern CHANNEL:LOW/HIGH`` the memory holds AWREADY low, WREADY low,
or raises no new B response (``aw``, ``w`` or ``b``) for LOW cycles out of
every LOW + HIGH, from a phase drawn from the seed. Long holds of one channel
let the others run ahead, so AW runs ahead of W, W of AW, and B responses pile
up. A test with a pattern fails when the pattern never met a transfer waiting
on it, and a test with ``--b-latency`` fails unless two write bursts were open
at once. Every test prints a ``write cover:`` line with the most write bursts
open at once and the cycles that each hold met.

With ``--r-latency N`` the first R beat of every read burst comes at least N
cycles after its AR, on top of the latency of the mode, so the block can use
up all 16 read IDs. A test with it fails unless every good frame had an AR
handshake that left all 16 read IDs outstanding, and unless, in the cycles with
all 16 outstanding, an R beat was interleaved and a burst completed ahead of an
older one. Every good frame prints a ``read limit`` line with the number of
such handshakes, the first and the last of them counted among the frame's read
bursts, how long before the frame's last R beat the last one came, and the
cycles with all 16 outstanding. Every test prints the totals in a ``read limit
cover:`` line.

With ``--hold-pattern b-disparity-last:N`` or ``b-confidence-last:N`` the B
response of the burst that ends the last row of that output plane comes N
cycles later than its latency alone would make it. The memory finds the plane
by address in the frame's layout. Writes use one ID, so the held response also
holds back every response behind it, and the two planes' last B responses come
apart only when the block issues the held plane's last AW after the other
plane's. How the tests use it is described in `Frame end after both planes`_.

The ``:last`` write error is given to the B response of the burst that
completes the frame's bytes of both planes. Because writes use one ID and B
responses return in AW order, that is the frame's last B response.

With ``--aw-after-w`` (on top of any mode) the memory raises AWREADY for a
burst only after it has seen WVALID of that burst, which AXI allows a
subordinate to do. A block that waits for AWREADY before it drives W would hang
here. In this mode AWREADY is also low in the first cycle after a port reset.

The memory queues the B response of a burst only once its AW and every one of
its W beats have been handshaken, with a latency of at least one cycle, and it
decides what it drives in a cycle from the handshakes of the edges before that
cycle. So it never shows a B response in or before the cycle of the AW
handshake or the WLAST handshake of its burst, whether the W beats come before
or after their AW. ``--b-latency``, the hold patterns, the plane hold and the
``/b`` holds only delay responses, and a port reset drops them. The proof of
`Frame end after both planes`_ assumes this rule of AXI4, so the memory model
also checks it on itself at the port in every test (see `Checks in every
test`_), and the ``write cover`` line prints the fewest cycles from the later
of the two handshakes to the B response. It was 1 under ideal memory
(``path_ideal_memory``, and a hand run with ``--aw-after-w``), 100 under the
fixed mode (hand runs with and without ``--aw-after-w``) and 1 to 23 under the
random mode without added B latency. The check never fired in the 20 tests run
for it with ``make test-top`` (the six ``read_limit_*`` tests,
``path_ideal_memory``, ``path_aw_after_w``, the five ``wr_*`` tests,
``held_error_writes``, ``skid_abort_write_owed``, ``reset_port_b_owed``,
``reset_port_w_mid_burst``, ``reset_abort_w_owed``, ``err_write_two_causes``
and ``err_write_last_b``) nor in the hand runs. Two faults planted in a scratch
copy of the harness show that it can fire. With the response queued once the
last beat but one of a burst was stored, ``path_ideal_memory`` failed from its
first write burst on with ``memory model: BVALID before the WLAST handshake of
its write burst``. With a burst answered at its WLAST handshake while no AW was
waiting for data, ``wr_hold_patterns`` failed with ``memory model: BVALID
before the AW handshake of its write burst``, and the assertion of
``tmk_post_write`` on a B response without an outstanding burst fired in the
next cycle. Under the random mode the check did not fire on the first fault in
``path_16x16_d16``, ``path_aw_after_w`` and ``wr_hold_patterns``, because the
drawn latencies put every early response after the last beat anyway, and those
tests failed on other checks of the planted copy.

Checks in every test
====================

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - VALID held and payload stable until READY on AR, AW and W
     - harness and SVA in ``tmk_tb``
   * - ``r_ready`` and ``b_ready`` high from the first edge after reset, and every valid, ready, ``pready`` and ``irq_o`` low in reset
     - harness and SVA
   * - INCR bursts of 16-byte beats, 16-byte aligned, no 4 KB crossing, ``cache`` 3 and the other attributes 0
     - harness and SVA
   * - At most one outstanding read burst per ID, IDs 0 to 15, writes on ID 0
     - harness
   * - Source reads are single 64-byte lines inside a source row window (row start to row start + roundup64(W)), and mesh reads lie inside a node row window of ``ceil((W/2 + 8)/16)`` beats
     - harness
   * - Every write burst lies inside one row's bytes of an output plane, at or beyond the plane's raster position
     - harness
   * - W strobes all set, W count equal to AW len + 1, WLAST on the last beat only
     - harness and SVA
   * - Every output byte written exactly once per good frame, nothing written twice in an aborted one
     - harness, at the frame end
   * - In a good frame, every R beat is handshaken before the cycle in which AWVALID of the frame's last write burst rises (see `Reads at the limit and at the frame end`_)
     - harness, every good frame
   * - When ``irq_o`` rises at a frame end, no write burst is open at the memory (accepted on AW and not answered on B), no W beat waits for its AW, no read burst is outstanding, and AWVALID, WVALID and ARVALID are low, as seen before that edge's handshakes. This holds for every frame, whether it ended normally or with a cause and whether or not the next START is pending, and a failure lists the open reads with their planes and rows
     - harness, every frame
   * - The B response of the burst that ends each output plane's last row returns within the frame. ``REC_CYCLES`` is at least the number of cycles from the START write to the frame's last B response, because a frame started on an idle block launches by the cycle after the write and ends only after that response
     - every good frame, the second part only where START found the block idle (the ``frame`` scenario without ``--back-to-back``)
   * - A read of ``STATUS`` that shows IDLE finds the memory with nothing outstanding and no AR, AW or W valid up
     - harness, every read of ``STATUS``
   * - No new AR or AW request later than the specification's last cycle after an R beat or B response with an error, or after an ABORT written while the memory model has a frame. A window closes at a reset, at the rise of ``irq_o`` and at a read of ``STATUS`` without BUSY, since a launch may follow each. Every test prints a ``request stop`` line with the events of each kind and the latest new request after one, and fails when it gave an error response or wrote an ABORT that the check did not see. The events that open a window, the first after a point where a launch may follow, are counted with the read bursts outstanding in their cycle
     - harness, every test with an error or an abort
   * - A B response only in a cycle after the AW handshake and the WLAST handshake of its burst, which AXI4 requires of the memory. This is a check of the memory model on itself. Writes use one ID, so each B response shown belongs to the oldest burst not yet answered
     - harness, every test
   * - Every APB access completes without wait states
     - harness
   * - No hang within a per-frame cycle limit or 100,000 cycles without an AXI handshake. On a hang the queues and the block's status are printed
     - harness
   * - Record sequence number, cause and configuration errors, and ``INT_STATUS.ERROR`` agreeing with the cause
     - every frame
   * - ``REC_RD_BURSTS`` and ``REC_WR_BURSTS`` equal the frame's AR and AW handshakes, ``REC_MISS_LEFT`` and ``REC_MISS_RIGHT`` its line reads of the left planes and of the right plane, and every AW of the frame has its B response within the frame
     - every frame, good, failed or aborted, back to back or not
   * - Nothing of a frame is outstanding (no read, no write without its B, no W beat waiting) when the next frame makes its first AR or AW, also when that request comes before the frame is closed
     - harness, every frame that follows another
   * - Every source line that holds a bilinear tap of nonzero weight (from the meshes in memory and the rectification formula) is fetched in the frame, every beat of every node row window is read, the write bursts ending on a 4 KB boundary inside a row equal the boundaries that the layout puts inside rows, and the counters are at least what these need
     - every good frame
   * - ``REC_INVALID`` equal to the model's invalid count
     - every good frame with ``--compare all``
   * - Disparity, validity and confidence of every pixel equal the model's
     - every good frame

On a pixel mismatch the harness prints the first eight pixels with the
configuration, seed, expected and actual values, and the model's outcome of
the uniqueness test and of the margin test with the pixel's total weight
``Wt``. For the first three it adds the model's intermediate values at that
pixel (rectified values, census codes, ``d1``, ``C1``, ``C2``, both test
outcomes with the ratio, the floor and ``Wt``, the right disparity, the
pre-median value and the sums at both winners) and a guess of the stage that
differs.

Targets
=======

Throughput is measured as the specification's section "Throughput and latency"
defines it. The frame is 1280 by 96 at 128 levels with the ``fixed`` memory
mode, and the interval runs from the W handshake of the beat that carries
disparity pixel (0, 16) to that of the beat carrying (1279, 63), divided by
48 x 1280. The test prints the figure, the whole-frame figure (``REC_CYCLES``
over W x H) and the latency from the START write to the first W handshake, and
fails above the limit. Both strips are tests of the basic path, so the
left-right check, the median and the uniqueness test are off in them. At the
reset settings the rate is measured only over the whole frame of ``make
full-frame``.

Accuracy is measured as the specification's section "Accuracy" defines it, on
the accuracy scene set below, with every register at its reset value. The
model's ``count_accuracy`` counts the non-occluded, bad and invalid pixels of
one output plane against the scene's truth and occlusion mask. The harness
counts the block's output and both models' per scene, pools the counts and
prints the bad rate, the invalid share and the strict rate of each. It fails
when the block's pooled bad rate or its margins over the double model are
beyond the specification's limits, and also when the frames are not exactly
the scene set or a register left its reset value.
``make model-accuracy`` renders the same set through the same code
(``accuracy_scenes`` in the renderer, ``AccuracyTable`` in the model), prints
the same table for the fixed-point and the double model, and exits non-zero on
the same checks.

.. list-table:: Accuracy scene set, 320 by 240, 64 levels, identity meshes
   :header-rows: 1

   * - Scene
     - Seed
     - Content
   * - slanted
     - 1000
     - A slanted background and two slanted rectangles, all with value noise
   * - steps
     - 1001
     - Four fronto-parallel rectangles in front of a fronto-parallel background, value noise
   * - periodic
     - 1002
     - A slanted background with stripes of period 8 to 16 pixels, a checkerboard of period 6 to 11 and a striped disc
   * - flat
     - 1003
     - A background with value noise, two rectangles of one flat colour, each 25% to 40% of the frame in width and height, and a textured rectangle

The seeds are those that the harness draws for frames 0 to 3 of test seed 1
(``1000 * seed + frame``), so the list entry of the test and the model tool
render the same pixels. The set is not changed to move a result. The periodic
scene has periods inside the disparity range and the flat scene has patches
far wider than the 31-pixel window, which no local matcher resolves. The target
counts only the pixels that such a matcher gets wrong without marking them
invalid.

The reset value of ``UNIQUENESS`` is chosen on a tuning scene set that
shares no scene with the accuracy scene set. Its scenes have the four kinds of
the accuracy set, the same size and levels and identity meshes, and
``tuning_scenes`` in the renderer gives them next to ``accuracy_scenes``.
``make model-tuning`` runs the fixed-point model on this set with every other
register at its reset value, and it fails when a tuning scene equals an
accuracy scene or when a register other than ``UNIQUENESS`` leaves its reset
value. No setting was measured on the accuracy scene set to choose it, but the
third rule below was written after the accuracy set had missed the limit at the
second choice.

First attempt, three scenes per kind
------------------------------------

The first attempt had three scenes of each kind, rendered from seeds 5000 to
5002 (slanted), 5010 to 5012 (steps), 5020 to 5022 (periodic) and 5030 to 5032
(flat), and only the ratio field. The sweep ran the ratios of a grid fixed
before the first run (0, 1, 2, 4, 8, 12, 16, 24, 32, 48, 64, 96 and 128). The
rule took the lowest ratio whose pooled bad rate meets the specification's 6%
limit, so that the invalid share stays as low as the limit allows. It picked 1.

.. list-table:: First attempt, uniqueness ratio sweep on three scenes per kind, fixed-point model, pooled percent of the non-occluded pixels (``make model-tuning``)
   :header-rows: 1

   * - ``UNIQUENESS``
     - Bad rate
     - Invalid share
     - Strict rate
   * - 0
     - 6.79
     - 15.51
     - 22.30
   * - 1
     - 5.59
     - 16.77
     - 22.36
   * - 2
     - 5.52
     - 16.89
     - 22.41
   * - 4
     - 5.39
     - 17.15
     - 22.54
   * - 8
     - 5.12
     - 17.64
     - 22.77
   * - 12
     - 4.87
     - 18.13
     - 23.00
   * - 16
     - 4.63
     - 18.61
     - 23.24
   * - 24
     - 4.18
     - 19.57
     - 23.74
   * - 32
     - 3.77
     - 20.50
     - 24.27
   * - 48
     - 3.13
     - 22.28
     - 25.41
   * - 64
     - 2.67
     - 24.02
     - 26.69
   * - 96
     - 1.87
     - 27.75
     - 29.63
   * - 128
     - 1.38
     - 31.55
     - 32.93

At the chosen ratio ``make model-tuning`` also ran the double model, which had
a bad rate of 5.71% and an invalid share of 16.29% on the same set. The
fixed-point model was 0.12 points below it in bad rate and 0.48 points above it
in invalid share. Most of the gain from ratio 0 to 1 is in the flat scenes
(10.08% to 5.57% bad), where the best and the second cost often tie and a tie
fails the test at every nonzero ratio.

With ratio 1, ``make model-accuracy`` measured a pooled bad rate of 6.57% for
the fixed-point model and 6.89% for the double model on the accuracy scene set,
so the specification's 6% limit was still missed there.

Second attempt, eight scenes per kind
-------------------------------------

Three scenes per kind gave a choice with no margin for the spread between
scenes of one kind. The set therefore grew to eight scenes per kind. The first three of
each kind are kept, and five are added, so the kinds take the seeds 5000 to
5007 (``slanted-1`` to ``slanted-8``), 5010 to 5017, 5020 to 5027 and 5030 to
5037 (``flat-8``).

The second attempt also has the margin test of the specification, so
``make model-tuning`` sweeps both fields of ``UNIQUENESS`` over a grid fixed
before the run: RATIO 1, 2, 4, 8, 16 and 32, at each of which a tie between
``C1`` and ``C2`` fails, by FLOOR 0, 2, 4, 8, 12, 16, 24, 32, 48 and 64. Each
tuning frame runs once, and the model's ``finish_frame`` applies every setting
to its stored costs, so the sweep takes under two minutes. The rule is the
first attempt's with two fields. Among the settings whose pooled bad rate meets
the 6% limit, it takes the one with the lowest pooled invalid share, and a tie
goes to the lower ratio and then to the lower floor.

.. list-table:: Second attempt, pooled bad rate in percent by RATIO (rows) and FLOOR (columns), fixed-point model on the tuning scene set (``make model-tuning``)
   :header-rows: 1
   :stub-columns: 1

   * - RATIO
     - 0
     - 2
     - 4
     - 8
     - 12
     - 16
     - 24
     - 32
     - 48
     - 64
   * - 1
     - 5.76
     - 5.47
     - 5.14
     - 4.48
     - 3.92
     - 3.43
     - 2.64
     - 2.09
     - 1.42
     - 1.02
   * - 2
     - 5.67
     - 5.47
     - 5.14
     - 4.48
     - 3.92
     - 3.43
     - 2.64
     - 2.09
     - 1.42
     - 1.02
   * - 4
     - 5.52
     - 5.38
     - 5.13
     - 4.48
     - 3.92
     - 3.43
     - 2.64
     - 2.09
     - 1.42
     - 1.02
   * - 8
     - 5.21
     - 5.13
     - 4.97
     - 4.46
     - 3.91
     - 3.42
     - 2.64
     - 2.09
     - 1.42
     - 1.02
   * - 16
     - 4.62
     - 4.56
     - 4.47
     - 4.15
     - 3.79
     - 3.38
     - 2.62
     - 2.08
     - 1.42
     - 1.02
   * - 32
     - 3.61
     - 3.56
     - 3.50
     - 3.28
     - 3.05
     - 2.83
     - 2.40
     - 1.99
     - 1.38
     - 0.99

.. list-table:: Second attempt, pooled invalid share in percent by RATIO (rows) and FLOOR (columns), same runs
   :header-rows: 1
   :stub-columns: 1

   * - RATIO
     - 0
     - 2
     - 4
     - 8
     - 12
     - 16
     - 24
     - 32
     - 48
     - 64
   * - 1
     - 16.58
     - 17.04
     - 17.58
     - 18.67
     - 19.65
     - 20.53
     - 22.04
     - 23.20
     - 24.88
     - 26.11
   * - 2
     - 16.72
     - 17.05
     - 17.59
     - 18.68
     - 19.65
     - 20.53
     - 22.04
     - 23.20
     - 24.88
     - 26.11
   * - 4
     - 16.99
     - 17.20
     - 17.62
     - 18.69
     - 19.65
     - 20.54
     - 22.04
     - 23.20
     - 24.88
     - 26.11
   * - 8
     - 17.54
     - 17.67
     - 17.92
     - 18.75
     - 19.69
     - 20.57
     - 22.06
     - 23.21
     - 24.88
     - 26.11
   * - 16
     - 18.63
     - 18.71
     - 18.87
     - 19.37
     - 19.97
     - 20.70
     - 22.14
     - 23.28
     - 24.92
     - 26.13
   * - 32
     - 20.72
     - 20.78
     - 20.88
     - 21.20
     - 21.56
     - 21.93
     - 22.73
     - 23.59
     - 25.13
     - 26.31

Every setting of the grid meets the limit on the tuning set, so every invalid
share above took part in the rule. The lowest is 16.58% at ratio 1 and floor 0,
which is also the setting with the highest bad rate (5.76%). The rule therefore
chose ratio 1 and floor 0 again, and the reset value of ``UNIQUENESS`` stays
0x0001. At that setting the double model has a bad rate of 5.93% and an invalid
share of 16.19% on the tuning set, so the fixed-point model is 0.18 points
below it in bad rate and 0.39 points above it in invalid share. The floor
lowers the bad rate of the periodic and flat scenes at a lower cost in invalid
pixels than a higher ratio does. For example floor 12 at ratio 1 gives 3.92%
bad and 19.65% invalid, while ratio 32 at floor 0 gives 3.61% bad and 20.72%
invalid. The rule does not weigh that, because it takes the least invalid
setting that meets the limit, and the enlarged set still put the setting
without a floor within the limit.

With the reset value 0x0001 ``make model-accuracy`` measures the same figures
as in the first attempt, because the setting is the same and a floor of 0
never fails the margin test. The pooled bad rate is 6.57% for the fixed-point
model and 6.89% for the double model, so the specification's 6% limit is
missed on the accuracy scene set. Both margins to the double model hold (bad
rate 0.32 points below it, invalid share 0.22 points above it).

The rule leaves no margin, and at these settings the tuning set is easier than
the accuracy set (5.76% against 6.57% bad). ``accuracy_320x240_d64`` therefore
stays in ``dv/tests/known_issues.txt``, and ``make model-accuracy``, which is
not part of ``make ci``, fails on the same limit. What the first attempt did to
the flat scene, and the figures of ``make model-accuracy-parts``, are in the
reference model's README, section "Accuracy".

Refinement is checked with the model's ``check_refinement`` on the block's
output with the median off, so that every refined value stands at its own
pixel.

Third attempt, the worst group of scenes
----------------------------------------

The second attempt measured the accuracy set at 0x0001, missed 6% there, and
only then was the rule given a margin. This third attempt changes only how the
reset value is chosen. The matcher, the margin test, both scene sets and the
grid of the second attempt stay as they are. The rule below was written here
before the sweep was run under it.

The tuning set is split into eight groups. Group k holds the k-th scene of each
kind (``slanted-k``, ``steps-k``, ``periodic-k`` and ``flat-k``), so each group
has the mix of kinds that the accuracy set has.

* A setting qualifies when its bad rate meets 6% in each of the eight groups,
  which covers the worst group as well as the pooled rate.
* Among the qualifying settings the one with the lowest pooled invalid share is
  chosen. A tie goes to the lower ratio, then to the lower floor.
* If no setting of the grid qualifies, the grid is extended toward larger
  floors until one does, and this section says so.

The accuracy scene set is never used to choose or to check a setting. With the
chosen value in place, ``accuracy_320x240_d64`` and ``make model-accuracy`` run
once each, which is the second measurement of the accuracy set under a value
chosen on the tuning set. The first was at 0x0001 above. The accuracy set had
also been measured at the earlier reset ratio 0 (see the reference model's
README, section "Accuracy").

``make model-tuning`` ran the grid of the second attempt, and its pooled figures
are those of the second attempt's tables. The worst group is the group with the
highest bad rate at that setting, so a setting qualifies when that rate meets
6%. Twelve settings miss in at least one group: ratios 1, 2, 4 and 8, each
at floors 0, 2 and 4. The other 48 qualify, so the grid was not extended.

.. list-table:: Third attempt, worst-group and pooled bad rate and pooled invalid share in percent of the non-occluded pixels, fixed-point model on the tuning scene set (``make model-tuning``)
   :header-rows: 1

   * - RATIO
     - FLOOR
     - Worst group bad rate
     - Pooled bad rate
     - Pooled invalid share
   * - 1
     - 0
     - 6.90
     - 5.76
     - 16.58
   * - 1
     - 2
     - 6.59
     - 5.47
     - 17.04
   * - 1
     - 4
     - 6.18
     - 5.14
     - 17.58
   * - 1
     - 8
     - 5.47
     - 4.48
     - 18.67
   * - 1
     - 12
     - 4.93
     - 3.92
     - 19.65
   * - 1
     - 16
     - 4.40
     - 3.43
     - 20.53
   * - 1
     - 24
     - 3.55
     - 2.64
     - 22.04
   * - 1
     - 32
     - 2.90
     - 2.09
     - 23.20
   * - 1
     - 48
     - 1.96
     - 1.42
     - 24.88
   * - 1
     - 64
     - 1.61
     - 1.02
     - 26.11
   * - 2
     - 0
     - 6.83
     - 5.67
     - 16.72
   * - 2
     - 2
     - 6.59
     - 5.47
     - 17.05
   * - 2
     - 4
     - 6.18
     - 5.14
     - 17.59
   * - 2
     - 8
     - 5.47
     - 4.48
     - 18.68
   * - 2
     - 12
     - 4.93
     - 3.92
     - 19.65
   * - 2
     - 16
     - 4.40
     - 3.43
     - 20.53
   * - 2
     - 24
     - 3.55
     - 2.64
     - 22.04
   * - 2
     - 32
     - 2.90
     - 2.09
     - 23.20
   * - 2
     - 48
     - 1.96
     - 1.42
     - 24.88
   * - 2
     - 64
     - 1.61
     - 1.02
     - 26.11
   * - 4
     - 0
     - 6.70
     - 5.52
     - 16.99
   * - 4
     - 2
     - 6.54
     - 5.38
     - 17.20
   * - 4
     - 4
     - 6.17
     - 5.13
     - 17.62
   * - 4
     - 8
     - 5.46
     - 4.48
     - 18.69
   * - 4
     - 12
     - 4.92
     - 3.92
     - 19.65
   * - 4
     - 16
     - 4.40
     - 3.43
     - 20.54
   * - 4
     - 24
     - 3.55
     - 2.64
     - 22.04
   * - 4
     - 32
     - 2.90
     - 2.09
     - 23.20
   * - 4
     - 48
     - 1.96
     - 1.42
     - 24.88
   * - 4
     - 64
     - 1.61
     - 1.02
     - 26.11
   * - 8
     - 0
     - 6.44
     - 5.21
     - 17.54
   * - 8
     - 2
     - 6.36
     - 5.13
     - 17.67
   * - 8
     - 4
     - 6.10
     - 4.97
     - 17.92
   * - 8
     - 8
     - 5.45
     - 4.46
     - 18.75
   * - 8
     - 12
     - 4.91
     - 3.91
     - 19.69
   * - 8
     - 16
     - 4.40
     - 3.42
     - 20.57
   * - 8
     - 24
     - 3.55
     - 2.64
     - 22.06
   * - 8
     - 32
     - 2.90
     - 2.09
     - 23.21
   * - 8
     - 48
     - 1.96
     - 1.42
     - 24.88
   * - 8
     - 64
     - 1.61
     - 1.02
     - 26.11
   * - 16
     - 0
     - 5.87
     - 4.62
     - 18.63
   * - 16
     - 2
     - 5.82
     - 4.56
     - 18.71
   * - 16
     - 4
     - 5.70
     - 4.47
     - 18.87
   * - 16
     - 8
     - 5.28
     - 4.15
     - 19.37
   * - 16
     - 12
     - 4.87
     - 3.79
     - 19.97
   * - 16
     - 16
     - 4.37
     - 3.38
     - 20.70
   * - 16
     - 24
     - 3.53
     - 2.62
     - 22.14
   * - 16
     - 32
     - 2.89
     - 2.08
     - 23.28
   * - 16
     - 48
     - 1.95
     - 1.42
     - 24.92
   * - 16
     - 64
     - 1.61
     - 1.02
     - 26.13
   * - 32
     - 0
     - 4.90
     - 3.61
     - 20.72
   * - 32
     - 2
     - 4.86
     - 3.56
     - 20.78
   * - 32
     - 4
     - 4.78
     - 3.50
     - 20.88
   * - 32
     - 8
     - 4.53
     - 3.28
     - 21.20
   * - 32
     - 12
     - 4.30
     - 3.05
     - 21.56
   * - 32
     - 16
     - 4.02
     - 2.83
     - 21.93
   * - 32
     - 24
     - 3.43
     - 2.40
     - 22.73
   * - 32
     - 32
     - 2.83
     - 1.99
     - 23.59
   * - 32
     - 48
     - 1.92
     - 1.38
     - 25.13
   * - 32
     - 64
     - 1.58
     - 0.99
     - 26.31

The rule chose ratio 16 and floor 0 (``UNIQUENESS`` 0x0010), with a worst group
of 5.87%, a pooled bad rate of 4.62% and a pooled invalid share of 18.63%. The
choice is close. Ratio 1 at floor 8 qualifies with 18.67% invalid, 0.04 points
more. At ratio 16 and floor 0 the double model has a bad rate of 4.69%, an
invalid share of 18.42% and a strict rate of 23.10% on the tuning set, so the
fixed-point model is 0.07 points below it in bad rate and 0.21 points above it
in invalid share.

With 0x0010 as the reset value, ``make model-accuracy`` and
``accuracy_320x240_d64`` each ran once on the accuracy scene set. Both met the
target. The block equals the fixed-point model on every pixel of the four
frames (0 mismatching pixels of 76,800 in each), so the block's rates are the
fixed-point model's.

.. list-table:: Second measurement of the accuracy scene set at ``UNIQUENESS`` 0x0010, percent of the non-occluded pixels (``make model-accuracy`` for both models, ``make test``, ``accuracy_320x240_d64``, for the block and both models)
   :header-rows: 1
   :stub-columns: 1

   * - Scene
     - Block and fixed-point bad
     - Block and fixed-point invalid
     - Block and fixed-point strict
     - Double bad
     - Double invalid
     - Double strict
   * - slanted
     - 0.42
     - 1.62
     - 2.04
     - 0.45
     - 1.53
     - 1.99
   * - steps
     - 0.46
     - 1.43
     - 1.88
     - 0.50
     - 1.33
     - 1.83
   * - periodic
     - 14.22
     - 64.41
     - 78.63
     - 14.49
     - 64.81
     - 79.31
   * - flat
     - 5.93
     - 18.79
     - 24.71
     - 6.16
     - 18.49
     - 24.65
   * - pooled
     - 5.26
     - 21.52
     - 26.78
     - 5.40
     - 21.50
     - 26.91

The pooled bad rate of 5.26% meets the specification's 6% limit. The block's
bad rate is 0.14 points below the double model's and its invalid share 0.02
points above it, so both margins of one point hold. Against 0x0001 the bad rate
fell from 6.57% and the invalid share rose from 19.35%, most of both changes in
the periodic scene (18.69% to 14.22% bad, 57.10% to 64.41% invalid). The accuracy
set is still harder than the tuning set taken as a whole (5.26% against 4.62%
bad), but it lies below the worst group (5.87%), which is the margin that this
rule was meant to give. ``accuracy_320x240_d64`` has left
``dv/tests/known_issues.txt``.

Two other tests run the reset value. ``full_reset_configuration`` programs
every register at its reset value apart from the frame size, the levels, the
bases and the strides (96 by 64 at 64 levels, the mixed scene, random memory timing), so it runs ratio 16
and floor 0 with the left-right check at threshold 1, the median and refinement
on, and compares disparity, validity and confidence of every pixel with the
model. The harness writes every configuration register before START, so this
test runs the value 0x0010 written by software, and ``regs_reset_values``
checks that ``UNIQUENESS`` reads 0x0010 after reset. A separate run of the
same frame with ``--expect-unique ratio``, which its list entry does not set,
counted 826 pixels failing the test at ratio 16 and 5,188 passing.
``conf_reset_periodic`` runs the same configuration on repeated texture, where
far more pixels fail (128 by 64 at 64 levels, seed 94, which is neither an
accuracy nor a tuning scene), and recomputes the uniqueness test at every pixel
with ``--expect-unique ratio``. In its frame 2,686 pixels with ``C1 < C2`` and
one tie fail the test, 5,359 pass, and every failing pixel is invalid in
memory.

SGM penalties
-------------

The reset values of ``SGM_CTRL.P1`` and ``SGM_CTRL.P2`` are chosen on the same
tuning scene set and its eight groups, by a rule analogous to the third attempt
above. It was written here before the sweep was run. ``make model-tuning-sgm``
runs the fixed-point model on every tuning scene with ``SGM_CTRL.MODE`` = 1 and
every other register at its reset value (``UNIQUENESS`` 0x0010, the left-right
check on with threshold 1, the median and refinement on), once for each pair of
this grid:

* P1 in 0, 1, 2, 3, 4, 6 and 8,
* P2 in 2, 4, 6, 8, 12, 16, 24, 32, 48 and 64,
* every pair, P1 above P2 included (70 settings).

The choice then goes as follows.

* A setting qualifies when its bad rate meets 6% in each of the eight groups.
* Among the qualifying settings the one with the lowest pooled invalid share is
  chosen.
* If no setting qualifies, the one with the lowest worst-group bad rate is
  chosen, ties going to the lower pooled invalid share, and the miss is
  reported with that figure. The grid is not extended.
* Any remaining tie goes to the lower P1, then to the lower P2.

Ties are certain in part of the grid. When P1 is at least P2 the neighbour
terms can never lower ``min(A - M, P2)``, so every such pair gives the same
output as P1 = P2, and the tie rule picks that pair.

The accuracy scene set is not used to choose. With the chosen pair in place,
``make model-accuracy-sgm`` measures it once, and the figures go below. The
limit is the specification's 6% pooled bad rate in SGM mode. There is no double
model of SGM mode, so no margin is measured. Before this rule was written the
model had run one tuning scene (``slanted-1``) at P1 = 2 and P2 = 8 to time the
sweep, and no other SGM setting had been run on either scene set.

``make model-tuning-sgm`` ran the grid once, in about eleven minutes. No setting
qualifies. Every pair misses 6% in at least one group, so the rule took the
lowest worst-group bad rate, which is P1 = 0 and P2 = 2 (6.59% in the worst
group, 4.63% bad and 26.96% invalid pooled). The reset value of ``SGM_CTRL``
is therefore 0x00020000 (ASW mode, P1 0, P2 2) instead of the provisional
0x00080200. At that earlier pair the tuning set had 9.11% bad in the worst
group, 7.13% bad and 10.62% invalid pooled.

.. list-table:: SGM penalties, worst-group bad rate in percent of the non-occluded pixels by P1 (rows) and P2 (columns), fixed-point model on the tuning scene set (``make model-tuning-sgm``)
   :header-rows: 1
   :stub-columns: 1

   * - P1
     - 2
     - 4
     - 6
     - 8
     - 12
     - 16
     - 24
     - 32
     - 48
     - 64
   * - 0
     - 6.59
     - 8.56
     - 10.21
     - 11.27
     - 13.28
     - 14.53
     - 15.73
     - 15.87
     - 15.80
     - 15.04
   * - 1
     - 8.22
     - 8.87
     - 8.71
     - 9.43
     - 11.45
     - 13.62
     - 16.83
     - 18.13
     - 18.29
     - 18.83
   * - 2
     - 8.20
     - 9.12
     - 8.93
     - 9.11
     - 10.67
     - 13.01
     - 16.26
     - 18.38
     - 19.85
     - 20.33
   * - 3
     - 8.20
     - 9.31
     - 9.28
     - 9.11
     - 10.45
     - 12.44
     - 15.94
     - 18.39
     - 20.71
     - 21.65
   * - 4
     - 8.20
     - 9.38
     - 9.53
     - 9.35
     - 10.29
     - 12.01
     - 15.69
     - 18.02
     - 21.29
     - 22.44
   * - 6
     - 8.20
     - 9.38
     - 9.82
     - 9.69
     - 10.15
     - 11.55
     - 15.33
     - 17.56
     - 21.21
     - 23.30
   * - 8
     - 8.20
     - 9.38
     - 9.82
     - 9.99
     - 9.63
     - 11.36
     - 14.87
     - 17.43
     - 20.60
     - 23.15

The periodic scenes decide the result. Their bad rate is lowest at P1 0 and
P2 2 (15.11%) and lies between 16.88% and 44.23% at every other pair. With P1
at 1 or above the flat scenes have 5.91% to 14.70% bad, while P1 = 0 keeps them below 2%
at an invalid share above 30%. We have not traced which pixels move between
bad and invalid. The chosen pair lies in a corner of the grid, and the worst
group still falls toward it, so a P2 of 0 or 1 was not measured and might do
better. The rule does not extend the grid.

With 0x00020000 in place ``make model-accuracy-sgm`` ran once on the accuracy
scene set and met the limit.

.. list-table:: Accuracy scene set in SGM mode at P1 0 and P2 2, fixed-point model, percent of the non-occluded pixels (``make model-accuracy-sgm``)
   :header-rows: 1
   :stub-columns: 1

   * - Scene
     - Bad
     - Invalid
     - Strict
   * - slanted
     - 0.99
     - 13.22
     - 14.21
   * - steps
     - 1.13
     - 14.70
     - 15.83
   * - periodic
     - 16.01
     - 49.46
     - 65.47
   * - flat
     - 1.40
     - 34.17
     - 35.58
   * - pooled
     - 4.85
     - 27.93
     - 32.78

The pooled bad rate of 4.85% meets the 6% limit, although the tuning set's
worst group did not (6.59%), so the margin that the group rule was meant to
give is absent in SGM mode. The invalid share is 6.41 points above that of ASW
mode at its reset value (21.52%), and SGM mode has no limit on it. The block's
own figure needs the harness's accuracy test in SGM mode, which was not run
here.

Weight checks
=============

Every pixel compared with the model checks the weights only where the scene
and the configuration let a wrong weight change a sum that reaches the output.
The default table gives one code to the five distances 1 to 4, so a distance
off by one is mostly invisible under it, and rendered colours seldom lie more
than 255 apart, so a sum of the three differences held in 8 bits would go
unseen. The weight tests therefore use a table, a shift and
scenes chosen to make each rule matter, and they say so in the log.

The tests named ``weights_*`` that do not draw their tables use one fixed
table, and two of them change only its entry 0. Its registers are ``WEIGHT_TABLE0`` 0x02461357, ``WEIGHT_TABLE1``
0x41503726, ``WEIGHT_TABLE2`` 0x20625173 and ``WEIGHT_TABLE3`` 0x77372615.
Every entry has a code that differs from both neighbours and from the entries
8 and 16 away, so an entry taken from the wrong place or the wrong register
changes a weight, and the table holds every code from 0 to 7. The last
register also writes 7 into the places of entries 30 and 31, which must be
ignored, so distances 30 and 31 weigh 0 only if the block never stores them.
These tests run with refinement on, the median off, and the uniqueness test
and usually the left-right check off, so that every pixel is valid and its
refined disparity and confidence show its sums.

``--expect-weights N`` counts, in the model's rectified planes, the distance
(after the shift) of every pair of a pixel and a neighbour up to 15 rows below
or 15 columns to the right inside the frame, once for each pass, and prints
the counts. The test fails when a distance from 0 to ``N - 1`` does not occur
in both passes, where 32 stands for 32 and beyond. So ``--expect-weights 33``
requires every table entry, both ignored places and a distance beyond the
table. ``--chroma random`` replaces the rendered left chroma plane by random
bytes drawn from the scene seed, so that the distances reach the whole range
of 0 to 765. The luma planes stay a stereo pair, so matching still works, and
the chroma acts only on the weights.

Uniqueness and margin checks
============================

Two options check the uniqueness and margin tests beyond the model comparison,
so that a test of a rule cannot pass on a frame where the rule never acts.

``--expect-gray`` reads every pixel of a uniform gray frame back from memory and
requires the outcome that the specification's algorithm gives for it, worked
out in the harness without the model. Every census code is 0 and every weight
is ``w0``, the weight of distance 0, so a cost is 0 unless its match lies left
of column 0, where it is ``N``. ``H(0)`` is 0, so ``d1 = 0`` and ``C1 = 0``.
``C2`` is ``H(2)``. It is nonzero only while the window holds column 0 or 1,
so it is ``2K`` up to ``x = 15``, ``K`` at ``x = 16`` and 0 from ``x = 17`` on,
where ``K`` is ``N w0^2`` times the number of window rows inside the frame.
With ``RATIO`` above 0 the pixels with ``x >= 17`` tie at 0 and
fail the uniqueness test. ``Wt`` is ``w0^2`` times the rows and the columns of
the window inside the frame, so the margin test fails at a pixel with
``x >= 2`` when ``512 N m < f cols``, where ``m`` is 2, 1 or 0 as above and
``cols`` is the number of window columns inside the frame. With ``FLOOR``
above 0 that holds for every pixel with ``x >= 17``, and a large floor with
few census points also fails some pixels with ``x`` from 2 to 16. A failing
pixel must be 0xFFFF and every other pixel valid at disparity 0. Under
``--compare all`` the confidence must be 255 at a valid pixel with ``x`` from
2 to 16 (and ``w0`` above 0), and 0 elsewhere. The left-right check, the
median and refinement cannot change this outcome. The check fails when a
rendered source plane is not uniform or a mesh is not the identity.

``--expect-unique`` recomputes both tests at every pixel from the model's
``C1``, ``C2`` and ``Wt``, the ratio and the floor. It requires the model's
outcome of each test to agree with its own rule (the model keeps the
uniqueness test, ratio alone, apart from the margin test), and requires every
pixel that fails either test to be 0xFFFF in memory (with confidence 0 under
``--compare all``). The value names what the frame must contain. With ``ties``
it must hold a failing tie (``C1 = C2``) and a failing tie at cost 0. With
``ratio`` it must hold a failing pixel with ``C1 < C2`` and a pixel with a
second cost that passes the uniqueness test. With ``margin`` it must hold a
pixel that passes the uniqueness test and fails the margin test, and a pixel
that passes both. The check fails when ``RATIO`` is 0 for ``ties`` or
``ratio``, or ``FLOOR`` is 0 for ``margin``. Each checked frame prints its
counts of ties, ties at 0, other failing pixels, passing pixels and pixels on
the boundary ``256 C1 = (256 - r) C2``, and of margin failures, margin
failures that pass the ratio, pixels passing both and pixels on the boundary
``512 (C2 - C1) = f Wt``.

Tests
=====

Features name what the RTL must contain: ``regs`` (register file and
sequencer), ``path`` (the basic path: identity mesh, default census,
both passes, winner-takes-all and the write manager), ``mesh`` (real
rectification), ``census`` (programmable census and weights), ``refine``,
``conf`` (uniqueness, margin and confidence), ``lr``, ``median``, ``errors`` (error
abort and recovery, software abort) and ``reset`` (reset in mid-frame). Tests on
the basic path set ``POST_CTRL`` and ``LR_CTRL`` to 0 and compare
disparity and validity only. Every test whose features leave out ``conf`` sets
``UNIQUENESS`` to 0 instead of relying on its reset value, so that the
uniqueness and margin tests stay off in it.

.. list-table::
   :header-rows: 1

   * - Test
     - Features
     - What it checks
   * - ``regs_reset_values``
     - regs
     - Reset value of every register, field masks of the working registers under six patterns, byte strobes, ``pslverr`` and zero data on unmapped offsets, read-only registers ignoring writes, ``CTRL`` reading zero, no START without ``pstrb[0]``, ``irq_o`` low with nothing pending
   * - ``regs_config_checks``
     - regs, path
     - Each of the thirteen configuration checks failed one field at a time (limits on both sides, check 12 at one above ``256 - NDISP``, at 255 and with check 2), each ending with cause CONFIG only, ``REC_CFG_ERR`` as the model computes it, no memory access and zero counters. A census point beyond N with an illegal offset is accepted. Then a correct frame
   * - ``regs_records_hold``
     - regs, path
     - Two frames without acknowledge, then a START held in HOLD with no traffic and ``SEQ`` unchanged, acknowledge without ``pstrb[0]`` ignored, records unchanged while held, launch after acknowledge, exact counters, ``REC_CYCLES`` within the harness's own count
   * - ``regs_overrun_pending``
     - regs, path
     - START while running becomes pending, a third START sets OVERRUN and is dropped, OVERRUN drives ``irq_o`` when enabled and clears only with ``pstrb[0]``, both frames correct, no third frame
   * - ``regs_abort_cases``
     - regs, path, errors
     - ABORT while idle, START and ABORT in one write, ABORT of a running frame, ABORT while aborting (no new cause), ABORT cancelling a pending start, START while aborting launching a correct frame
   * - ``path_16x16_d16``
     - path
     - The smallest frame and range
   * - ``path_gray_uniform``
     - path
     - Uniform gray frame, where costs tie and the lowest disparity wins, with the uniqueness test off. Every pixel must be valid at disparity 0 (``--expect-gray``)
   * - ``path_left_edge_d128``
     - path
     - 64 columns at 128 levels, so most candidates reach left of column 0
   * - ``path_80x48_d48``
     - path
     - A range that is not a power of two
   * - ``path_ideal_memory``
     - path
     - Back-to-back responses with no latency or stalls
   * - ``path_page_edge_strides``
     - path
     - Padded strides and bases just below 4 KB boundaries, so bursts split at the boundary
   * - ``path_padded_strides``
     - path
     - Padded strides with a repeated texture at 16 levels
   * - ``path_back_to_back_reconfig``
     - path
     - Three frames, each START written while the previous frame runs, with a new size, range and scene in the working registers (shadowing)
   * - ``path_1280x48_d128_random``
     - path
     - Full width at 128 levels under random latency, reordering and stalls
   * - ``path_random_d96``, ``path_random_d112``, ``path_random_d80_periodic``
     - path
     - Ranges of 96, 112 and 80 levels on other scenes and seeds under random memory timing
   * - ``path_throughput_identity``
     - path
     - Throughput with the identity mesh, limit 8.5 cycles per pixel
   * - ``path_aw_after_w``
     - path
     - Random memory timing where AWREADY waits for WVALID of its burst (``--aw-after-w``). The frame must complete and match, and at least one W beat must be accepted ahead of its AW
   * - ``wr_b_delayed_far``
     - path
     - Every B response at least 10,000 cycles behind its last W beat, so that every write burst of the frame is open at once and the frame's end must wait for the last of them
   * - ``wr_aw_only_when_buffered``
     - path
     - R withheld for 3,000 cycles from output row 16, so that the engine runs dry with the write side part way through a row. Every AW raised before or during the stretch must have had all its W beats sent (``--starve-at``)
   * - ``wr_hold_patterns``
     - path
     - AWREADY held 300 of every 500 cycles, WREADY 500 of every 800 and B 700 of every 850, out of phase, on top of random timing, so that AW runs ahead of W, W ahead of AW and B responses pile up
   * - ``wr_b_late_disparity``, ``wr_b_late_confidence``
     - path, refine, conf, lr, median
     - The last B response of the disparity plane, or of the confidence plane, 20,000 cycles late in the reset configuration, compared on every pixel. From the other plane's last B response until the held one, the frame must not end (see `Frame end after both planes`_)
   * - ``mesh_radial``
     - path, mesh
     - Radial lens meshes on both cameras
   * - ``mesh_outside_invalid``, ``mesh_outside_replicate``
     - path, mesh
     - Meshes pointing outside the source under both outside policies
   * - ``mesh_extreme_invalid``, ``mesh_extreme_replicate``
     - path, mesh
     - Nodes far outside the source that must not wrap, both policies
   * - ``mesh_wide_node_rows``
     - path, mesh
     - 512 columns with radial meshes under random memory timing, so a node row takes more than one read burst
   * - ``mesh_throughput_vertical``
     - path, mesh
     - Throughput with meshes moving sources up to 40 rows, limit 10 cycles per pixel
   * - ``mesh_right_row_outside_lr``
     - path, mesh, refine, conf, lr, median
     - Outside policy invalid, the left mesh identity and the right mesh the identity moved up by one row (``rowup``), so output row 0 samples right row -1 and every ``IR`` of that row is set. Reset configuration otherwise. Besides the model comparison, every pixel of row 0 is read back and must be 0xFFFF with confidence 0 (``--expect-invalid-row 0``)
   * - ``mesh_right_row_outside_nolr``
     - path, mesh, refine, conf, median
     - The same with the left-right check off (``LR_CTRL`` 0), so row 0 is invalid through ``IR`` alone
   * - ``census_random_pattern``, ``census_random_pattern_b``
     - path, census
     - Random census patterns of 1 to 24 points, random weight tables, distance shifts 2 and 0
   * - ``census_unused_points``
     - path, census, refine, conf, lr, median
     - Seven frames, back to back, programming 1, 3, 6, 12, 18, 23 and 6 legal points (``--set CENSUS=unused``). The 81 unused points of the first six frames hold every pair of DX and DY values outside [-3, 3] (-8 to -4 and 4 to 7), and the 18 of the last frame hold one such value in one field and a legal value in the other. Every write to ``CENSUS_COUNT`` and the census points sets random bits outside their fields, and each register must read back its fields alone. Every frame is compared with the model, which ignores the unused points
   * - ``refine_parabola``
     - path, refine
     - Refinement within 1/16 pixel of the double-precision parabola on every refined pixel
   * - ``refine_range_ends``
     - path, refine
     - Refinement where the winner sits at 0 or at the top of the range (``dmax`` is below ``D - 1`` near the left edge), which stays integer
   * - ``refine_top_of_range``
     - path, refine
     - Repeated texture at 16 levels over 96 columns, so winners sit at 0 and at ``D - 1`` itself, where the output stays integer
   * - ``conf_gain_uniqueness``
     - path, conf
     - Uniqueness ratio 40 and confidence gain 3, compared on every pixel. Pixels with ``C1 < C2`` must both fail and pass the test (``--expect-unique ratio``)
   * - ``conf_gray_ties``
     - path, conf
     - Uniform gray frame at ratio 10. Every pixel with ``x >= 17``, where ``C2`` ties ``C1`` at 0, must be invalid with confidence 0 and every other pixel valid at disparity 0 (``--expect-gray``), and the ties must fail (``--expect-unique ties``)
   * - ``conf_flat_ties``
     - path, refine, conf
     - Flat patches wider than the window in a textured scene, 192 by 96 at 48 levels, ratio 4, refinement on. Ties between ``C1`` and ``C2``, some at cost 0, must fail the test and leave their pixels invalid (``--expect-unique ties``)
   * - ``conf_margin_floor``
     - path, conf
     - Repeated texture, 96 by 48 at 48 levels, ratio 1 and floor 12 (``UNIQUENESS`` 0x0C01), gain 2, compared on every pixel. Both tests are recomputed at every pixel from the model's ``C1``, ``C2`` and ``Wt`` and the model must agree. Every pixel failing either test must be invalid with confidence 0, and the frame must hold a pixel that passes the ratio test and fails the margin test and one that passes both (``--expect-unique margin``)
   * - ``conf_gray_margin``
     - path, conf
     - Uniform gray frame at ratio 10 and floor 255 (``UNIQUENESS`` 0xFF0A) with the default six census points. The outcome of ``--expect-gray`` at this floor leaves ``x`` from 2 to 8 valid, fails the margin test alone at ``x`` from 9 to 16 and both tests from ``x = 17`` on, and every pixel is read back against it. ``--expect-unique ties,margin`` must see failing ties at cost 0, margin failures that pass the ratio test and pixels that pass both
   * - ``conf_reset_periodic``
     - path, refine, conf, lr, median
     - The reset configuration (``UNIQUENESS`` 0x0010) on repeated texture, 128 by 64 at 64 levels, compared on every pixel. The uniqueness test is recomputed at every pixel, and pixels with ``C1 < C2`` must both fail and pass it (``--expect-unique ratio``)
   * - ``lr_default_threshold``, ``lr_threshold_zero_d128``
     - path, lr
     - Left-right check at threshold 1, and at threshold 0 with 128 levels
   * - ``median_only``
     - path, median
     - The invalid-aware median without refinement
   * - ``full_reset_configuration``
     - path, refine, conf, lr, median
     - The reset configuration, compared on every pixel
   * - ``full_radial_random_census``
     - all but regs
     - Radial meshes, a random census, uniqueness and gain together
   * - ``full_vertical_b2b_vary``
     - all but regs
     - Three back-to-back frames with new sizes and ranges, a vertical mesh on the right camera, random weights, uniqueness and gain
   * - ``counters_b2b_page_vary``
     - all but regs
     - Four back-to-back frames with new sizes, ranges, census patterns and post-processing, rows starting just below 4 KB boundaries and ideal memory. Each frame's count is closed 200 cycles after its interrupt, after the next frame's first requests, and every record's counters are compared with the traffic of its own frame
   * - ``read_limit_vertical_b2b``
     - path, mesh
     - Three frames back to back, 64 by 32 at 32 levels, with read data at least 800 cycles behind its AR (``--r-latency``) and vertical meshes on both cameras that move the sources by up to 24 rows, so that the samples of one output row fall on many source rows and every frame has all 16 read IDs in flight (see `Reads at the limit and at the frame end`_). The outside policy is replicate, so every pixel stays valid
   * - ``read_limit_b_backlog_b2b``
     - path, mesh
     - The same with every B response at least 1,500 cycles behind its last W beat, so that each frame ends with many write bursts open, which the pending frame must wait for
   * - ``read_limit_full_b2b_vary``
     - all but regs
     - The same meshes with read data 1,000 cycles late, over three back-to-back frames with new sizes and ranges, a random census, uniqueness ratio 20, confidence gain 1, the left-right check, the median and refinement
   * - ``read_limit_error_read``
     - path, mesh, errors
     - SLVERR on the 30th read burst of a frame of ``read_limit_vertical_b2b``, whose first beat comes while all 16 read IDs are in flight (``--stop-at-read-limit``), with the next START pending. The failed frame's record and counters are checked, and the pending frame must match the model and reach the limit again
   * - ``read_limit_error_write``
     - path, mesh, errors
     - SLVERR on the B response of the 23rd write burst, 64 by 64 pixels on the ``fan`` mesh with B responses 3,000 cycles late, so that the response comes while all 16 read IDs are in flight. Then a correct frame
   * - ``read_limit_abort``
     - regs, path, mesh, errors
     - ABORT 0, 10, 20 and 30 cycles after the 28th AR handshake of a frame of ``read_limit_vertical_b2b``, each while all 16 read IDs are in flight, and each followed by a clean frame
   * - ``random_draw_101`` to ``random_draw_107``
     - all but regs
     - Two frames each with size, range, scene, both meshes, outside policy, census, weights, shift, uniqueness ratio, left-right, median, refinement, gain and margin floor drawn from the seed (``--randomize``)
   * - ``random_draw_108_w320_d128``
     - all but regs
     - The same draw at a fixed 320 columns and 128 levels
   * - ``err_read_slverr``, ``err_write_decerr``
     - path, errors
     - An error response in mid-frame, the cause bit, ``STATUS`` IDLE alone and the memory empty once the failed frame has ended, then a correct frame
   * - ``err_read_decerr_pending``, ``err_write_slverr_pending``, ``err_read_burst_count``
     - path, errors
     - The same with the next START pending. The next frame launches and is correct, and the failed frame's record survives it
   * - ``err_read_exokay``
     - path, errors
     - EXOKAY on every beat of the first read burst of left luma row ``H/2``, which must give the cause RD_SLVERR, then a correct frame
   * - ``err_write_exokay``
     - path, errors
     - EXOKAY on a B response in mid-frame, which must give the cause WR_SLVERR
   * - ``err_write_conf_decerr``
     - path, errors
     - DECERR on the first burst of confidence row ``H/2``, so that a B error of the confidence plane gives WR_DECERR as one of the disparity plane does
   * - ``err_write_last_b``
     - path, errors
     - SLVERR on the frame's last B response, after every byte of both planes has been written. The frame must still end with the cause WR_SLVERR
   * - ``err_write_two_causes``
     - path, errors
     - SLVERR on the seventh write burst and DECERR on the eighth, with B responses 400 cycles late so that the eighth is accepted before the first error returns. Both cause bits must be set
   * - ``skid_abort_after_start``
     - regs, path, errors
     - ABORT at every cycle from 0 to 24 after START with ARREADY held low from START, then at every second cycle from 26 to 60 with R withheld from START instead, so that the abort meets the launch, the first mesh requests and the first fills
   * - ``skid_abort_mesh_fetch``
     - regs, path, mesh, errors
     - ABORT during the first mesh row reads of radial meshes, with AR held, R withheld, or both
   * - ``skid_abort_line_fills``
     - regs, path, errors
     - ABORT after every sixth read burst from 4 to 67, with AR held, and with AR held and R withheld
   * - ``skid_abort_frame_body``
     - regs, path, refine, conf, lr, median, errors
     - ABORT while output rows 2, 6, 10 and 14 of 48 are written, in the reset configuration, one round with B responses withheld too
   * - ``skid_abort_last_rows``
     - regs, path, refine, conf, lr, median, errors
     - ABORT while the last three source rows are read, and while the last output rows are written with B responses withheld
   * - ``skid_abort_twice``
     - regs, path, errors
     - Two aborted frames in a row before each clean frame, the second aborted 3 cycles after its START
   * - ``skid_abort_read_error``
     - regs, path, errors
     - A withheld read burst answers SLVERR after the ABORT, so the cause is ABORT and RD_SLVERR
   * - ``skid_abort_start_pending``
     - regs, path, refine, conf, lr, median, errors
     - START written while the held abort drains, so the next frame launches as soon as the aborted one ends and must match the model
   * - ``skid_abort_miss_counters``
     - regs, path, errors
     - The miss counters of frames aborted with AR held, the case where a cache's line request is dropped in a skid, equal the line reads at the port
   * - ``skid_abort_write_owed``
     - regs, path, errors
     - ABORT while output rows are written with AWVALID waiting on a held AWREADY, with W beats owed to accepted bursts on a held WREADY, with both, and with W and B held. Every waiting AW must be accepted and every owed W beat sent before the frame ends
   * - ``held_error_reads``
     - regs, path, errors
     - SLVERR instead of an ABORT, given to a read burst withheld while ARREADY is held, after every sixth read burst from 4 to 64. The error reaches the block when the holds end, in the same cycles as the requests that waited, which tests the bound on new requests after an R error
   * - ``held_error_writes``
     - regs, path, errors
     - SLVERR instead of an ABORT, given to the next B response owed while AWREADY is held and B withheld, at output rows 2 to 44 in steps of 6, which tests the same bound after a B error
   * - ``reset_port_mid_frame``
     - path, reset
     - ``rst_ni`` and the port reset together in mid-frame with transactions in flight, APB access in the first cycle after reset, registers back at reset values, then a correct frame
   * - ``reset_port_wide_reads``
     - path, reset
     - The port reset of ``reset_port_mid_frame`` at 320 by 64 with radial meshes under random memory timing
   * - ``reset_abort_idle_reset``
     - path, reset, errors
     - ABORT, wait for ``STATUS.IDLE``, check that nothing is in flight at the memory, then ``rst_ni`` alone and a correct frame
   * - ``reset_port_w_mid_burst``, ``reset_port_b_owed``
     - path, reset
     - ``rst_ni`` and the port reset together while WREADY is held part way through a write burst, or while B responses are withheld. No W beat may follow the reset without a new AW, and the next frame must be correct
   * - ``reset_abort_w_owed``
     - path, reset, errors
     - ABORT while accepted bursts are owed W beats on a held WREADY, then ``STATUS.IDLE`` only once every owed beat is sent, then ``rst_ni`` alone and a correct frame
   * - ``accuracy_320x240_d64``
     - path, refine, conf, lr, median
     - Accuracy target on the accuracy scene set, every pixel also compared with the model
   * - ``weights_table_shift2``
     - path, census, refine, conf
     - The weight table above at shift 2 on a mixed scene, every distance from 0 to 31 and beyond in both passes (``--expect-weights 33``), every pixel valid and compared
   * - ``weights_table_shift0_lr``
     - path, census, refine, conf, lr
     - The same table at shift 0, with the left-right check at threshold 0 and the margin floor 8, so that the column weight sums and the total weights decide validity
   * - ``weights_chroma_shift4``, ``weights_chroma_shift7``
     - path, census, refine, conf
     - Random left chroma (``--chroma random``), so that distances of 256 to 765 occur, at shifts 4 and 7. At shift 4 every table entry and a distance beyond the table occur, and at shift 7 distances 0 to 4
   * - ``weights_b2b_shift_table``
     - path, census, refine, conf, lr
     - Three frames back to back with a new size, range and scene each, a random table each and the shifts 0, 4 and 7, so that the next frame's table and shift sit in the working registers while a frame runs
   * - ``weights_smallest_frame``, ``weights_smallest_lr_margin``
     - path, census, refine, conf (and lr)
     - The table above on the smallest frame, 16 by 16 at 16 levels, where every window meets all four frame edges and all but one pixel of the last row come from phantom steps. The second test adds the left-right check at threshold 0 and the margin floor 4
   * - ``weights_smallest_d128``
     - path, census, refine, conf, lr, median
     - The same frame at 128 levels, eight groups per pixel, in the reset configuration apart from the table
   * - ``weights_widest_rows``
     - path, census, refine, conf, lr
     - The table above on 1280 by 16 pixels, the widest rows, with ideal memory
   * - ``weights_tallest_columns``
     - path, census, refine, conf, lr
     - The table above on 16 by 800 pixels, the tallest frame, with ideal memory
   * - ``weights_left_outside_invalid``, ``weights_left_outside_replicate``
     - path, mesh, census, refine, conf
     - The left mesh ``upleft`` under both outside policies, so that row 0 and column 0 of the left camera lie outside. Under the invalid policy those pixels are flagged and row 0 must be invalid (``--expect-invalid-row 0``), and their neighbours must keep the weights that the colours give, because invalid flags never change a weight
   * - ``weights_centre_zero``
     - path, census, refine, conf, lr
     - The table above with code 0 at distance 0 (``WEIGHT_TABLE0`` 0x02461350), so that a pixel and every neighbour of its own colour weigh 0, with the left-right check on
   * - ``weights_gray_zero_centre``
     - path, census, refine, conf, lr, median
     - A uniform gray frame under that table, where every weight, every ``Sv`` and every ``Wt`` is 0 and every ``H`` ties at 0, with the left-right check at threshold 0 and the margin floor 64. Every pixel must be valid at disparity 0 with confidence 0 (``--expect-gray``)
   * - ``phantom_abort_sweep``
     - regs, path, errors
     - ABORT at points at most 25 cycles apart over the window of the phantom column steps of a 16 by 16 frame, placed by a calibration frame, each followed by a clean frame (see `Aborts and resets at the frame end`_)
   * - ``phantom_reset_sweep``
     - path, reset
     - ``rst_ni`` and the port reset together at points placed the same way, each followed by a clean frame

Aborts with held reads
======================

The read-request skid buffers in ``tmk_top`` and the read manager are emptied
by an abort and not by a frame start, so a frame start relies on an abort
having left no read behind. The ``held-abort`` scenario aims at that. Each
round either runs a clean frame, compared with the model with exact counters,
or starts a frame and aborts it at a point while the memory holds requests
back:

.. list-table::
   :header-rows: 1

   * - Round
     - ABORT written
   * - ``start+N``
     - N cycles after the START write. The holds begin before START
   * - ``reads=N``
     - once the frame has had N AR handshakes
   * - ``src=R``
     - once a left luma line of source row R has been read
   * - ``row=R``
     - once the write beats have reached output row R (both planes in raster order)
   * - ``tail:GAP``
     - at points at most GAP cycles apart, placed by a calibration frame over the frame end (see `Aborts and resets at the frame end`_). It takes no holds
   * - ``clean``
     - a frame that runs to its end

A negative row counts from the frame end (``-1`` is the last row), and
``A..B`` or ``A..B:STEP`` makes one round per value. A point other than
``start+N`` may take a delay, as in ``row=-1+0..40:8``, and the range then
applies to the delay. The ABORT is written exactly that many cycles after the
point, without holds or a random lead. With ``/clean`` every round of a range
is followed by a clean frame. The flags ``/ar``, ``/r``
and ``/b`` hold ARREADY low, withhold R beats or withhold B responses, and
``/aw`` and ``/w`` hold AWREADY or WREADY low. After
``start+N`` the holds run from START. After any other point they begin at the
point, and the round waits until ARVALID waits under ``/ar``, a read is
outstanding under ``/r``, a write is outstanding under ``/b``, AWVALID waits
under ``/aw`` and an accepted AW is owed W beats under ``/w``, and fails if
that takes more than 4,000 cycles. Withheld read data can stop the block before
it raises another AR, so ``/ar/r`` needs only a waiting or outstanding read.
The block may send W beats ahead of their AW, so ``/aw/w`` likewise needs only
one of the two.
The holds then last 4 to 40 cycles more before the ABORT and 0 to 120 after
it, drawn from the seed, so that the client skids fill up behind a waiting AR.
With ``/err`` a withheld burst answers SLVERR, so the cause is ABORT and
RD_SLVERR. With ``/rerr`` (which needs ``/r``) or ``/werr`` (which needs
``/b``) no ABORT is written. A withheld read burst, or the next B response
owed, answers SLVERR instead, so the cause is RD_SLVERR or WR_SLVERR alone.
``STATUS`` must then show BUSY without ABORTING until the holds end. With
``/pend`` the next frame's START is written while the aborted frame drains,
and that frame runs next. When R is released, every burst whose
latency has passed competes for each beat, so the withheld data returns
interleaved and out of order.

After each aborted frame the test does what a driver must. It waits for
``irq_o``, checks that ``INT_STATUS`` holds DONE and ERROR and that the record
is full, reads the record (sequence number, cause, no configuration error,
``REC_CYCLES`` within the harness's count, ``REC_RD_BURSTS`` and
``REC_WR_BURSTS`` equal to the AR and AW handshakes, ``REC_MISS_LEFT`` and
``REC_MISS_RIGHT`` equal to the line reads of each cache) and acknowledges it.
Without ``/pend`` it then polls for ``STATUS.IDLE`` and checks that ``STATUS``
is IDLE alone, that ``SEQ`` has moved on and that the memory holds no
transaction. Every byte of an aborted frame is written at most once and
inside its planes, and a read outside the rows of the current or queued frame,
or with no frame running, fails the test. A test also fails when no ABORT met a
waiting AR although a round held AR, no outstanding read although a round
withheld R, no waiting AW although a round held AW, or no W beats owed although
a round held W. A burst whose AW waited at the ABORT must keep AWVALID up and
send all its W beats, which the port checks and the empty memory at IDLE
confirm.

The skids cannot be seen from the ports, so a request held in one is inferred
from a waiting AR. The assertions at the end of ``tmk_top`` check at every
frame start and between frames that no skid or client holds a request, and
from the second cycle between frames on that no new AW starts. With the drop
condition left out of a plane packer's burst offer, a deliberate test bug in a
scratch copy, that AW check fired on six AWs issued after the aborted frame of
``phantom_abort_sweep`` had ended, which neither the request-stop check nor
the abort assertion of ``tmk_post_write`` saw.

The ``skid_abort_*`` tests abort 86 frames and compare 17, with reads held on
AR or withheld on R at many points of a frame. Two faults planted in a scratch
copy, a skid that is never flushed and one that is flushed for one client only,
each make them fail. At most 8 of the 16 read IDs were outstanding in these
tests. An empty read path at a frame start is therefore argued (design
document, section "Skid buffers") and checked in every test, but it is not
proved for every sequence.

Aborts and resets at the frame end
==================================

The last 15 output pixels of a frame are formed during the 15 phantom column
steps, after the last column of the last row. An abort or a reset in those
steps must leave nothing behind, or the next frame starts with phantom steps
or an end-of-frame flag of the old one. The ports do not show the phantom
steps, so ``phantom_abort_sweep`` and ``phantom_reset_sweep`` place their
points from the frame's own timeline, measured at the ports in the same test.

The round ``tail:GAP`` first runs an undisturbed calibration frame of the
test's configuration. It must match the model and show a last R beat, W beats
and a rising ``irq_o``, or the test fails before any point is placed. With
ideal memory the timeline from START does not depend on the pixels. In a 16
by 16 frame output pixel (0, 0) needs every source row and column, so it is
formed after the last R beat. The first W beat comes at least ``L`` cycles
later, where ``L`` is the latency from forming the last pixel of a burst to
its W beat, so ``L`` is at most ``first W - last R``. The phantom steps end
when pixel (15, 15) is formed, ``L`` cycles before the last W beat, and take
at least 30 cycles at two cycles a step. Their last 30 cycles therefore lie
between ``last W - (first W - last R) - 30`` and the last W beat.

The test spreads its points evenly over that window, from its start to two
cycles before the last W beat (the APB write of the ABORT takes two cycles),
with no gap above ``GAP``. The number of points follows from the window. A
gap below 30 puts at least one point inside the phantom steps, so a ``GAP``
of 30 or more is refused. The argument assumes that ``L`` is the same for
every burst.

For example, the calibration frame on the RTL of this tree (16 levels, the
median and the left-right check off, ``make test``, ``phantom_abort_sweep``)
takes its last R beat 493 cycles after START, its first W beat at 930 and its
last W beat at 1,457. The window then runs from 990 to 1,455, and ``tail:25``
places 20 points. A change of the block's latency moves the window with it.

Every disturbed frame must keep to the calibrated timeline up to its point.
Its last R beat and first W beat, where they come before the point, must fall
within two cycles of those of the calibration frame, or the test fails,
because the point would not sit where the window put it. The slack is there
because the last W beat of frames of one configuration was seen to move by
one cycle. Each disturbed frame is followed by a frame compared with the
model. The aborted rounds print how many disparity bytes they wrote, which
rises by one row every one or two points.

Frame end after both planes
===========================

The specification ends a frame when the last B response of both output planes
has returned. Both planes end on the same last pixel, so in every other test
their last B responses come close together, and a block that ended the frame
on either plane's last B could pass them. ``wr_b_late_disparity`` and
``wr_b_late_confidence`` hold one plane's last B response for 20,000 cycles
(``--hold-pattern``). Once the other plane's last B is accepted, the harness
reads ``INT_STATUS``, ``REC_ACK`` and ``STATUS`` every 200 cycles until the
held response is accepted. ``INT_STATUS.DONE``, the FULL bit of the record
that the frame will write and ``irq_o`` must stay clear, and ``STATUS.BUSY``
must stay set. A read counts only if the held response was still outstanding
when it completed. The frame must then end, with its record, counters and
output checked as in every test. The check on ``irq_o`` and the open write
bursts in `Checks in every test`_ and the lower bound on ``REC_CYCLES`` would
see an early end here too, because it would come about 20,000 cycles before
the held response, but no faulty block has shown this yet (see below).

Because B responses return in AW order, only the plane whose last AW comes
second can be held apart from the other. On this RTL the block issues the
disparity plane's last AW second at 96 by 32 pixels and 32 levels, and the
confidence plane's at 64 by 32 (seen on seeds 1 to 8 under random memory
timing and on one run under ideal memory), so the tests use these sizes. The
specification leaves this order free, and a change of the write manager can
move it. The test then fails with a cover message that gives both AW cycles.
It also fails when the two last B responses come less than 10,000 cycles apart
or when fewer than eight reads fall between them.

A deliberate fault was applied to a scratch copy of the tree, never to the
branch: ``&plane_done_i`` replaced by ``|plane_done_i`` in
``rtl/tmk_post_write.sv``, which was expected to end the frame on either
plane's last B response. Both tests pass on it. Their logs, and those of 60
further runs compared line by line with the unchanged tree (16 to 96 columns,
the three memory modes, long holds of AW, W and B, both plane holds, read and
write errors, aborts, back-to-back frames and the page layout), are the same
on both, so the fault changed nothing seen at the ports in any of them.

``make formal-equiv-frame-end`` proves the fault equivalent to the RTL within
``tmk_post`` (see `Formal proofs`_), so no test at the ports can catch it. On
its own, with its done inputs free, ``tmk_post_write`` would end the frame
early on the fault, so the proof takes the two packers with it. Both packers
take their last pixel in the same cycle. Once one of them has taken its last
burst, every beat of the other is queued, and the other offers a burst in
every cycle until it is done. The write manager raises that burst's AW in the
first cycle in which no AW waits. A cycle with nothing owed in between would
need the B response of the AW before it in the cycle of that AW's own
handshake, which AXI4 forbids. With such B responses the two differ. In a
scratch Verilator run of the proof's wrapper at 16 by 16 pixels, with a pixel
in every cycle, WREADY high, AWREADY high every other cycle and every B
response in the cycle of its AW handshake, the fault raised ``frame_done``
two cycles before the original did, from a cycle in which the confidence
plane's last AW was not yet raised.

A second scratch copy, with a planted
harness fault that never records the held plane's last B as accepted, fails
both tests with ``frame 0 ended before the last B response of the confidence
plane: INT_STATUS 0x1, REC_ACK 0x1, STATUS 0x08 and irq_o 1`` (and the same
for the disparity plane), which shows that the watch reports an end that comes
before a B response it counts as open.

Reads at the limit and at the frame end
=======================================

The block may keep 16 read bursts outstanding, one per ID. Most tests stay
below that, because with identity meshes a run of output pixels needs only a
few new source lines at a time. In a hand run of the harness, outside the
list, two 64 by 48 frames with identity meshes and read data 2,000 cycles late
kept at most 6 reads outstanding. A few tests reach 16 in passing, for example the two throughput
strips in their logs of an earlier run, but no test checked it before. The
``read_limit_*`` tests take the block to the limit in normal
operation. Read data comes at least 800 or 1,000 cycles after its AR
(``--r-latency``), and vertical meshes on both cameras rotate and shear the
sources by up to 24 rows, so the samples of one output row fall on many source
rows. In a 64 by 32 frame every source row is read before the first output,
so the reads run at the pace of the memory (in frame 0 of
``read_limit_vertical_b2b`` the last R beat came 11,359 cycles after START and
the first W beat 13,269). The random memory mode picks a ready burst for every
beat, so the late data returns interleaved and out of order. Each frame must
show all 16 IDs in flight, and the test must show interleaving and reordering
in those cycles (see `Memory model`_). The meshes alone already reach the
limit. In a hand run of ``read_limit_vertical_b2b`` with ``--r-latency 1``
the three frames had all 16 IDs in flight for 443 cycles in all, against
9,234 cycles at 800.

A frame that ends normally has no read outstanding, so the limit cannot span a
frame end. What the tests show is a frame that uses every ID, ends, and hands
the port to the pending frame, which uses every ID again from its 21st or 22nd
read burst on. The table gives the figures of one run (``make test-top`` with
``HARNESS_ONLY`` naming the three tests). In every frame the last handshake
that took the 16th ID was the 73rd, so the last 13 read bursts of a 64 by 32
frame, and the last 55 of the 32 by 48 frame, came with fewer IDs in flight.
By then most lines have been fetched for earlier output rows. In
``read_limit_b_backlog_b2b`` up to 26 write bursts were open at once, so each
frame end waited on a pile of B responses before the next frame launched.

.. list-table:: All 16 read IDs in flight, per frame (``make test-top``, the ``read_limit_*`` tests)
   :header-rows: 1

   * - Test
     - Frame
     - AR handshakes that took the 16th ID, of all
     - First and last of them
     - Cycles with 16 outstanding
   * - ``read_limit_vertical_b2b``
     - 0, 1, 2
     - 43, 41 and 43 of 86 each
     - 22 and 73
     - 3,317, 3,349 and 2,568
   * - ``read_limit_b_backlog_b2b``
     - 0, 1, 2
     - 47, 48 and 48 of 86 each
     - 22 and 73
     - 3,296, 3,241 and 3,261
   * - ``read_limit_full_b2b_vary``
     - 0 (64 by 32, 32 levels), 1 (32 by 48, 64 levels), 2 (64 by 32, 128 levels)
     - 40 of 86, 44 of 128 and 49 of 86
     - 21 and 73, 22 and 73, 22 and 73
     - 3,224, 4,031 and 4,031

The specification bounds the new requests after an R error, a B error and an
ABORT (section "Errors and abort"). At the limit the read manager has no free
ID, so a request can be waiting for one when the event comes, and an ID that
comes free after the event must not carry it out past the bound.
``read_limit_error_read``, ``read_limit_error_write`` and ``read_limit_abort``
bring each event to the limit. With ``--stop-at-read-limit`` the harness takes
every event that opens a request-stop window (the R beat or B response
handshaken with the error, or the access phase of the ABORT write), counts the
read bursts outstanding at the memory in that cycle, and fails with the event,
its cycle and the count unless all 16 are in flight. The request-stop check of
`Checks in every test`_ runs on the same events, and the records and counters
are compared as in the other error tests.

The vertical meshes reach the limit only at the start of a frame, while the
block fetches the many source rows that its first rectified rows need, and long
before the first W beat (in frame 0 of ``read_limit_vertical_b2b`` the last
handshake that took the 16th ID came at about cycle 4,500 after START and the
first W beat at 13,269). Later rows need about one new source row per plane,
and the block then keeps two or three reads in flight. A hand run at 1,280 by
32 with the vertical meshes and ``--r-latency 800`` had all 16 in flight only
after its 16th to 18th of 1,661 read bursts, and one at 64 by 96 only up to its
75th of 263. So no B response can meet the limit on these meshes, and
``read_limit_error_write`` runs on the harness's ``fan`` mesh instead. It is
the identity down to the middle node row and then shears the source by 120 rows
per node column, so the first rectified rows below the middle sweep every
source row left below it across the width. Those rows are read for the first
time in one burst of misses while the output rows of the upper half are
written, and B responses 3,000 cycles late keep the bursts of those rows open
through it. At 64 by 64 the frame after the failed one had all 16 IDs in flight
from its 112th to its 168th of 170 read bursts, for 3,318 cycles, the first W
beat coming 22,039 cycles after START. Most of the rest of the frame samples
the clamped last row, which the replicate policy keeps valid.

.. list-table:: Events at the read limit (``make test-top``, the three tests)
   :header-rows: 1

   * - Test
     - Event
     - Read IDs in flight
     - Latest new AR or AW after it
     - Failed frame before its end
   * - ``read_limit_error_read``
     - SLVERR on the 30th read burst (``burst=29``), harness cycle 2,967
     - 16
     - none
     - 50 AR, no AW
   * - ``read_limit_error_write``
     - SLVERR on the B response of the 23rd write burst (``burst=22``), harness cycle 36,014
     - 16
     - none
     - 144 AR, 28 AW and 28 B
   * - ``read_limit_abort``
     - ABORT 0, 10, 20 and 30 cycles after the 28th AR handshake
     - 16 at each
     - none
     - 16 reads outstanding at each, no write

No new request followed any of these events, although the remaining reads
returned and freed their IDs while the frames drained. A hand run of the ABORT
rounds on another seed (154) did see a new request in the cycle after one of
its ABORTs, the last cycle that the specification allows.

The error bursts and the ABORT points were chosen from hand runs before the
tests were listed. SLVERR with ``burst=20``, ``25``, ``29`` and ``45`` met 16
IDs on seeds 153 to 155, ``burst=35`` met 15 on two of them, ``burst=60`` met
13 to 15 and ``burst=75`` two or three, which the check reported as failures.
On the ``fan`` frame ``burst=20``, ``22`` and ``24`` of the writes met the
limit on seeds 153 to 156, and ``burst=16`` and ``burst=28`` did not. ABORTs 0
to 40 cycles after the 30th AR handshake met it on seed 154 and those 50 and 60
cycles after met 15. The choice rests on the timing of this RTL, and a change
of the block can move an event off the limit, which the tests then report as a
failure.

The specification states that a frame which ends normally has no read burst
outstanding, because every read of the frame feeds its output. The check at the
rise of ``irq_o`` comes after the last W beat, the B latency of the memory and
the interrupt flop. The harness checks a tighter bound that follows from the
same rule. A read that feeds the output must return before the output that
depends on it is buffered, and the block raises ``aw_valid`` of a burst only
once all its beats are buffered. So in a good frame every R beat must be
handshaken before the cycle in which AWVALID of the frame's last write burst
rises, and the harness takes the latest rise of AWVALID among the frame's
accepted write bursts. Every good frame prints that cycle beside its last R
beat in its ``timing`` line.

The bound still leaves thousands of cycles, because the block reads the last
source rows before it can form the output rows whose 31-row windows reach
them. A bound per pixel (the lines that hold a pixel's own taps return before
the W beat of that pixel) is not checked. It would not be tighter at the frame
end, because the last source row feeds the last output row. In the six tests run for this section (the three above,
``path_aw_after_w``, ``wr_b_delayed_far`` and ``counters_b2b_page_vary``) the
last R beat came 2,373 to 18,376 cycles before the last rise of AWVALID, for
example 6,061 cycles in frame 0 of ``read_limit_vertical_b2b`` (R beat 11,359
cycles after START, AWVALID 17,420). No faulty block was run against the
bound. A fault planted in a scratch copy of the testbench wrapper, not of the
RTL, raised one extra read with ID 15 after the handshake of the frame's last
AW and hid its data from the block. Under ideal memory ``path_16x16_d16``
then failed on the bound (R beat 1,459 cycles after START, last rise of
AWVALID at 1,457), while the check at the rise of ``irq_o`` (1,462) passed.
``REC_RD_BURSTS`` caught it too, because the read came from outside the
block.

SGM mode
========

In SGM mode the model forms the path sum ``S`` of the specification and runs
selection, the left-right check and the median on it, so the top-level tests
compare the planes with the model exactly as in ASW mode. Every test of SGM
mode needs the feature ``sgm`` and sets ``SGM_CTRL``. The SGM unit ``tmk_sgm``
also has a testbench of its own, because its path memories and the left-path
loop have cases that a whole frame reaches only by chance.

Top-level tests
---------------

The harness has four additions for SGM mode.

.. list-table::
   :header-rows: 1

   * - Option
     - Meaning
   * - ``--set SGM_CTRL=random``
     - SGM mode, with P1 and P2 drawn from the seed for each frame. A third
       of the draws of each penalty take 0 or 127
   * - ``--scene top``
     - Random luma whose right view is the left view moved by ``ndisp - 1``
       columns, so that most winners lie at the top level
   * - ``--expect-top-level``
     - Every frame must have a valid output pixel whose winner is
       ``ndisp - 1``
   * - ``--write-pending REGISTER``
     - With ``--back-to-back``, the named registers keep the running frame's
       value until the next START is pending and are only then written with
       the next frame's, so the pending frame must launch with the new value

``--expect-gray`` also knows SGM mode. In a uniform gray frame every ``C`` is
0 for ``d <= x`` and ``N`` beyond, so paths 2 and 3 are 0 at every candidate,
path 0 climbs one level a column from column 0, and path 1 from column
``max(0, x - y)``, each step costing ``min(N, P1)`` and at most ``P2``. The
harness works out ``C2 = S(x, y, 2)`` from that and checks every pixel, its
confidence included, against the uniqueness and margin rules with
``Wt = 512``.

The SGM rows of ``dv/tests/list`` are these.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``sgm_16x16_d16``, ``sgm_16x16_d128_random``,
       ``sgm_48x32_d32_random``, ``sgm_96x48_d64_random``,
       ``sgm_160x32_d128_random``
     - Frames of 16 to 128 levels from 16 by 16 up, several scenes, random
       penalties, random memory timing in the last
   * - ``sgm_penalty_ends``, ``sgm_p1_above_p2``
     - P1 and P2 at 0 and 127 in all four pairs and in between, and P1 above
       P2, which the specification allows
   * - ``sgm_largest_costs``
     - 24 census points and P2 = 127 on a periodic scene, so path costs reach
       their bound of 151
   * - ``sgm_widest_rows``, ``sgm_tallest_columns``
     - A 1280-column row, the whole depth of the path memories, and 800 rows
       of 16 columns, so that every path restarts at its edge columns many
       times
   * - ``sgm_gray_uniform``
     - Gray frames at four penalty pairs with the uniqueness test and a
       margin floor of 7, checked pixel by pixel with ``--expect-gray``
   * - ``sgm_top_of_range_d128``, ``sgm_top_of_range_d16``,
       ``sgm_left_edge_d128``
     - Winners at ``ndisp - 1`` (``--expect-top-level``) and candidates that
       reach left of column 0
   * - ``sgm_full_post``, ``sgm_reset_configuration``,
       ``sgm_refine_parabola``, ``sgm_lr_threshold_zero_d128``
     - The left-right check, median, uniqueness and margin tests with
       ``--expect-unique ratio,margin``, refinement with ``--refine-check``
       and confidence, all on ``S``
   * - ``sgm_mesh_radial``, ``sgm_mesh_cache_pressure``
     - Real meshes, and the tile cache with every read ID in flight
       (``--r-latency 800``), so that ``tmk_sgm`` takes its groups with
       irregular gaps
   * - ``sgm_abort_mid_frame``, ``sgm_err_read_pending``,
       ``sgm_err_write_decerr``, ``sgm_reset_port_mid_frame``,
       ``sgm_reset_abort_w_owed``
     - Aborts while source rows are still read, AXI errors and resets in
       mid-frame, each followed by a compared frame, so that nothing of the
       path memories survives into the next frame
   * - ``sgm_mode_switch_b2b``
     - ASW, SGM, SGM with P1 above P2 and ASW again, back to back with new
       sizes, ``SGM_CTRL`` written only once the next START is pending
   * - ``sgm_widest_rows_d112``, ``sgm_widest_rows_d16``
     - 1280-column rows at 7 groups a pixel, where the last word of each
       column in a path memory holds one group, and at 1 group a pixel,
       where ``tmk_sgm`` may hold its input off, with the left-right check
   * - ``sgm_80x32_d80_random``, ``sgm_112x48_d112_random``,
       ``sgm_penalty_ends_d112``
     - Odd group counts (5 and 7 groups a pixel, 3 in ``sgm_p1_above_p2``),
       with drawn penalties and with P1 and P2 at 0 and 127 in the pairs
       that ``sgm_penalty_ends`` leaves out
   * - ``sgm_narrow_16x48_d112``, ``sgm_narrow_32x32_d80``
     - Frames of 16 and 32 columns, narrower than the range, with the
       left-right check, median, refinement and uniqueness test on
   * - ``sgm_uniqueness_margin_d48``
     - The uniqueness and margin tests at ratio 96 and floor 6 with drawn
       penalties (``--expect-unique ratio,margin``). Penalties at 0 make
       ``S = 4C``, so many pixels tie
   * - ``sgm_mesh_radial_pressure_post``
     - The radial mesh with every read ID in flight, as in
       ``sgm_mesh_cache_pressure``, with every post-processing step on
   * - ``sgm_abort_sweep_d48``, ``sgm_abort_sweep_d112``,
       ``sgm_abort_first_rows``, ``sgm_reset_sweep_d48``
     - ABORT every 1,000 or 200 cycles from START to the frame end, ABORT
       in output rows 0, 1, 2 and the last under held channels, and port
       resets every 1,800 cycles, each followed by a compared frame. The
       ``SGM_CTRL`` lists are chosen so that the aborted or reset frames run
       in SGM mode and the next frames alternate between ASW and SGM mode
   * - ``sgm_starve_mid_frame``, ``sgm_write_hold_patterns``
     - R withheld for 8,000 cycles from output row 16, until the engine
       runs dry, and the AW, W and B channels held in patterns with delayed
       B responses, so that ``tmk_sgm`` waits on its input and on its
       output credits in mid-frame
   * - ``sgm_err_write_pending_asw``, ``sgm_err_read_asw_pending_sgm``
     - An AXI error with the next START pending, where the pending frame
       runs in the other mode
   * - ``sgm_mode_flip_b2b_d112``
     - SGM and ASW in turn at one size and 112 levels, back to back, with
       ``SGM_CTRL`` written once the next START is pending
   * - ``sgm_random_draw_301``, ``sgm_random_draw_302``,
       ``sgm_random_draw_303_w192_d128``, ``sgm_random_draw_304_d80``,
       ``sgm_random_draw_305_d112``, ``sgm_random_draw_306_w16``
     - Size, range, scene, meshes and registers drawn from the seed as in
       `Random draws`_, in SGM mode with random penalties, three of them
       at a fixed range or width
   * - ``sgm_throughput_identity``, ``sgm_throughput_vertical``
     - The two throughput strips of `Targets`_ in SGM mode, against the same
       limits of 8.5 and 10 cycles per pixel

The list runner has no seed option, so a row is run on another seed by hand
with its own options and ``--seed N`` at the end, which replaces the row's
seed, for example::

    build/harness/tmk_harness --name sgm_random_draw_301 --randomize --frames 2 \
        --back-to-back --set SGM_CTRL=random --compare all --seed 7005

The SGM rows were run this way on seeds 7000 and up, 1,459 runs over 44 rows
(from 5 seeds of ``sgm_widest_rows`` to 150 of ``sgm_16x16_d128_random``),
beside 44 runs of four ASW draws. No run showed a
mismatch with the model, a failed assertion or a time-out. The only failures
were cover goals that a seed's draw can miss. ``--layout page`` asks for a
write burst of each plane split at a 4 KB boundary, which 11 of 50 seeds of
``sgm_random_draw_302`` and 3 of 12 of the ASW row ``random_draw_103`` did
not reach. ``--expect-unique margin`` asks for a pixel that fails the margin
test alone, which 4 of 20 seeds of ``sgm_uniqueness_margin_d48`` did not
reach when both penalties were drawn near 127.

Unit testbench of the SGM unit
------------------------------

``make unit-sgm`` runs ``tb_sgm`` (``dv/unit/sgm``) on ``tmk_sgm`` at the
shipping configuration with seeds 5 and 1213. The testbench draws the costs of
each frame itself, gives them to the reference model through DPI, and expects
every output group, in order, to carry ``S`` of the model in ``hsum``, 512 in
``total_weight`` and every other field of its input group. In ASW mode it
expects every group unchanged. A frame fails on a wrong group, a missing or
extra group, a valid output outside a frame or after its last group, and a
watchdog of 20,000 cycles plus 16 a group. Each seed runs the frame list below with its own costs, penalties and
pacing.

.. list-table::
   :header-rows: 1

   * - Frames
     - What they check
   * - ``sgm_full_rate_1280``, ``sgm_full_rate_256``,
       ``asw_full_rate_256``, and ``mode_sgm_g``, ``after_abort_busy``,
       ``after_abort_g2`` and ``after_reset_sgm_row0``
     - At 128 levels with the input always valid and the output always
       ready, the groups of the rows after the first are taken in at most
       one cycle a group plus 8 cycles, across 1280 columns once
   * - ``sgm_rate_g*``, ``sgm_narrow_1280``
     - Full rate below eight groups, where the unit may hold groups off. The
       rate is printed and has no limit
   * - ``sgm_g*``, ``random_*``
     - Every group count from 1 to 8 and random shapes, modes, penalties and
       pacing
   * - ``sgm_p0_p0``, ``sgm_p127_p127``, ``sgm_p127_p0``, ``sgm_p0_p127``,
       ``sgm_p1_above_p2``, ``sgm_large_sums``, ``sgm_sum_bound``
     - Penalties at their ends, P1 above P2, and cost patterns that drive
       ``S`` above 255, above 511 and to its bound
   * - ``sgm_pixel_gap_*``, ``sgm_periodic_gap_*``
     - One idle input cycle after every pixel, or after a fixed number of
       groups, the case of design review row 13
   * - ``sgm_stall_*``, ``sgm_gaps_bursty``, ``sgm_height_16``
     - Long output stalls that fill the output FIFO, input bursts and a
       taller frame
   * - ``asw_g1``, ``asw_g5``, ``asw_g8``
     - The ASW pass-through, which must keep a fixed latency while the
       output is ready
   * - ``mode_*``
     - Mode and size changes, each frame launched in the cycle after the
       last output of the frame before
   * - ``abort_*``, ``after_abort_*``
     - An abort between two groups of one pixel, in row 0, at the first
       group, in ASW mode, with the input idle or offering the next group in
       the abort cycle, each followed by a compared frame
   * - ``reset_*``, ``after_reset_*``
     - A reset in mid-frame between clock edges, in both modes, and a frame
       launched in the first cycle after it

Concurrent assertions of the testbench check that ``group_o`` is held while
stalled, that every valid and ready output is low in reset (also in
mid-cycle, right after an asynchronous reset), and that ``group_ready_o``
does not move when ``group_valid_i`` is flipped in mid-cycle. A run fails
unless the expected sums reached above 255, above 511 and the bound. The
assertions of ``tmk_sgm`` and its path modules run in every frame, among them
the read-before-write order of each path memory.

Unit testbench of the selection unit
------------------------------------

``make unit-sel`` runs ``tb_sel`` (``dv/unit/sel``) on ``tmk_sel`` with the
seeds 11, 2027 and 604 (``SEL_SEED_SGM``), each over the whole frame list. The
ASW frames take their expected results from the testbench's own model of the
selection rules. The SGM frames that follow draw census costs (``N`` for a
right column left of column 0) and the penalties, get ``S`` from
``sgm_path_sum`` of the reference model through DPI, and then replace ``S`` of
some pixels by patterns within 0 to 604. Every group carries ``total_weight``
512, and the expected left and right results come from the model's
``select_disparity`` and right view on the same sums. The testbench's rules
check the model on every pixel as well, and a disagreement fails the run.

The SGM frames cover 16 to 128 levels, full rate at 128 levels with no input
stall allowed, random input and output stalls, ties, flat and zero pixels,
sums at 604, minima at 0, at ``x`` and at ``ndisp - 1``, lower sums on the
disparities beyond ``x``, both sides of the ratio limit at ratios 1, 3, 16 and
255 and of the margin floor at 1, 45 and 255, random left-right and median
settings, and an abort and a reset in SGM mode followed by clean frames of both
modes. A run fails when one of its 23 SGM cover points is never hit.

Search offset
=============

The search offset ``o`` moves the window of ``D`` levels to ``o`` to
``o + D - 1`` (design document, section "Search offset"). It changes the block
wherever a right pixel is placed, so the tests aim at the right-column delay of
``tmk_vagg``, the right flag delay of ``tmk_cwgt``, the pixels with ``x < o``
that have no candidate, the right pixels ``W - o`` to ``W - 1`` that no left
pixel reaches, and the release rule of ``tmk_post``. The reference model
takes the offset, so the top-level tests compare every pixel with it as at
``o = 0``, and each changed unit runs frames at offsets in its own testbench.

Top-level tests
---------------

Every row of the offset needs the feature ``offset``. The harness has three
additions for it.

.. list-table::
   :header-rows: 1

   * - Option
     - Meaning
   * - ``--set SEARCH_OFFSET=o``
     - The offset by name, or a comma list with one value per frame
   * - ``--disparity-base L``
     - Renders every true disparity of the scenes ``L`` levels larger (the
       right view is read ``L`` columns further on), so that a scene lands in
       the window of an offset
   * - ``--right-mesh band``, ``--band C``
     - The identity moved left by ``C`` source columns (20 by default), so
       that output columns 0 to ``C - 1`` sample left of the source

In every frame with an offset the harness reads back each pixel with
``x < o``, which must be invalid with confidence 0, and prints the count of
those that are not. ``--expect-gray`` works out the gray frame at an offset in
both modes, ``--expect-top-level`` asks for a valid winner at ``o + D - 1``,
and the ``config`` scenario adds check 12 at one above ``256 - NDISP``, at
255, together with check 2 (``NDISP`` 144 at ``o = 120``), and a legal frame
at ``256 - NDISP``. An accuracy test at an offset prints its figures beside the
limits of ``o = 0`` and fails only when its frames are not the shifted scene
set.

The offset rows of ``dv/tests/list`` are these. Each compares every frame with
the model.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``offset_0_d128``, ``offset_1_d128``, ``offset_2_d128``,
       ``offset_15_d128``, ``offset_16_d128``, ``offset_17_d128``,
       ``offset_127_d128``, ``offset_128_d128``
     - The bypass at ``o = 0``, reads of the delay that need the write of the
       step before, offsets around the lane and slot boundaries, and half the
       delay depth, at 128 levels with every post-processing step on (review
       rows 20 and 21)
   * - ``offset_240_d16``, ``offset_160_d64``
     - The top of the 256-level range at 16 levels, and an offset above 128
       at 64 levels (review row 20)
   * - ``offset_width_at_offset``, ``offset_width_below_offset``
     - Frames of 64 columns at ``o = 64`` and of 32 at ``o = 128``, where no
       pixel has a candidate and the frame must still end (review row 19)
   * - ``offset_16_widest_rows``
     - 1280-column rows at ``o = 16``, where a right stream short by ``o`` a
       row would drift (review row 19)
   * - ``offset_band_outside_o16``, ``offset_band_outside_o32``,
       ``offset_band_outside_o128``
     - The invalid outside policy with the right mesh moved left by 20
       columns, so that right columns 0 to 19 are flagged, with the left-right
       check and the median on (review row 18)
   * - ``offset_uniqueness_margin``
     - Repeated texture at ``o = 64`` with the uniqueness and margin tests
       (``--expect-unique ratio,margin``)
   * - ``offset_gray_uniform``, ``offset_sgm_gray``
     - Gray frames at offsets 5, 20 and 40, and in SGM mode at 24 and 3,
       checked pixel by pixel with ``--expect-gray``
   * - ``offset_sgm_d64``
     - SGM mode at ``o = 48``
   * - ``offset_top_of_range_o128``
     - Winners at ``o + D - 1 = 255`` (``--expect-top-level``)
   * - ``offset_change_b2b``
     - Four frames back to back at offsets 0, 128, 17 and 240,
       ``SEARCH_OFFSET`` written only once the next START is pending
   * - ``offset_abort_mid_frame``, ``offset_reset_mid_frame``
     - An abort with AR held and a port reset in mid-frame at ``o = 128``,
       each followed by a compared frame at ``o = 16``
   * - ``offset_config_checks``
     - The configuration checks at ``o = 96``, check 12 among them, then a
       correct frame
   * - ``offset_base128_scenes``
     - Slanted, steps and periodic scenes with disparities of 128 to 255 at
       ``o = 128``
   * - ``offset_throughput_identity``, ``offset_throughput_vertical``
     - The two throughput strips of `Targets`_ at ``o = 128`` on scenes with a
       disparity base of 128, against the limits of 8.5 and 10 cycles per
       pixel, which the specification keeps at every offset
   * - ``offset_accuracy_o128``
     - The accuracy scene set with a disparity base of 128 at ``o = 128`` (see
       `Throughput and accuracy at an offset`_)

``make full-frame-offset`` runs one 1280 by 800 frame at ``o = 128`` on a
scene with a disparity base of 128, outside CI. No result of these rows was
recorded when this plan was written.

Reference model
---------------

``make model-test`` runs the model's tests of the offset. They check the
register and check 12 on both sides of its limit, that a rejected offset reads
no memory, random frames at random offsets (some past the frame width) against
a direct reading of the specification in both modes, pixels with ``x < o``,
frames with ``W <= o``, the right pixels ``W - o`` to ``W - 1``, refinement at
both window ends and at ``o + D = 256`` (code 0x0FF0), ``IR(x - d1)`` with a
band of right pixels outside the source, and the uniform gray frame at an
offset.

They also check a shift relation between two runs. Run A is a pair at
``o = 0``, and run B the same pair with the right view ``s`` columns further
on (right column ``j`` of B shows column ``j + s`` of A) at ``o = s``, for
``s`` = 1, 16, 17, 64 and 128. Where both runs read the same pixels, B must
give the winner, refined value, pre-median and output of A plus ``s`` (plus
``16 s`` in the plane), the same costs, flags, validity and confidence, and a
partner right disparity ``s`` larger. With ``rc`` the largest ``|DX|`` of the
census pattern, that holds for ``s + D + 14 + rc <= x <= W - 16 - rc``, with
one column more on each side for the median. One scene per shift (slanted,
mixed, steps and periodic, 256 by 32 at 32 levels) runs in ASW mode at the
reset configuration with confidence gain 1. In SGM mode path 0 starts at
column 0, where a cost is ``N`` in B and a real cost in A, so no pixel of a
general scene qualifies. The path test therefore builds frames whose costs on
the first ``s + D - 1`` columns are ``N`` in both runs, and compares every
pixel from ``x = s + D - 1`` on (one more for the median) in both modes.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - Target
     - Frames at an offset
     - What they check
   * - ``unit-regs``
     - Reset value, field mask, shadow copy under a pending START, the
       configuration cases of check 12 and a reset in mid-frame
     - ``SEARCH_OFFSET`` reads 0 after reset and takes bits 7:0, the running
       frame keeps its offset, and check 12 passes at 128 + 128, 240 + 16 and
       160 + 64 and fails at 129 + 128, 241 + 16, 255 + 16 and 193 + 64, alone
       and beside other checks. ``header_check.cpp`` checks the new fields of
       ``sw/tmk_regs.h``
   * - ``unit-lbuf``
     - ``offset_1``, ``offset_2``, ``offset_0_after``, ``offset_17``,
       ``offset_15``, ``offset_127``, ``offset_128``, ``offset_160``,
       ``offset_240``, ``offset_no_partner``, ``offset_at_width``,
       ``offset_full_rate``, ``offset_max_width``, ``offset_abort`` and
       ``offset_reset`` with the frames after them, ``ends_offset_37``, and
       the stopped frames and their successors at offsets from 0 to past the
       frame width
     - Every packet's ``inv_right`` is the flag of column ``x - o``, and 0
       for ``x < o``, with one right pixel in ten flagged. The assertions of
       the flag delay run in every frame
   * - ``unit-agg``
     - ``offset_full_rate``, ``offset_full_rate_top``,
       ``offset_full_rate_16``, ``offset0_g8`` to ``offset128_g1`` (``o`` =
       0, 1, 2, 15, 16, 17, 127 and 128 at 128 and 16 levels with output
       stalls), ``offset240_16``, ``offset160_64``, ``offset_width_equal``,
       ``offset_width_below``, a restart and an abort at an offset with the
       frames after them, ``sgm_offset``, ``sgm_offset_top`` and eight
       ``offset_random*`` frames
     - Every vertical and horizontal sum against the cost formula with right
       column ``x - o - k``. At full rate a frame may take one cycle a group
       at 128 levels and two at 16 levels, where the delay takes a read and a
       write a step. The assertions of ``tmk_vagg_delay`` run in every frame
   * - ``unit-sel``
     - ``offset_1``, ``offset_2``, ``offset_16_full_rate``, ``offset_17``,
       ``offset_127_full_rate``, ``offset_128_full_rate``,
       ``offset_128_stalls``, ``offset_240_d16``, ``offset_240_d16_fast``,
       ``offset_160_d64``, ``offset_100_d96_bursty``, ``offset_refine_off``,
       ``offset_40_short_row``, ``width_is_offset``, ``width_below_offset``,
       ``width_16_offset_240``, ``width_one_past_offset``, and an abort at
       ``o = 90`` while the unreached right pixels drain, with the frame after
       it. In SGM mode ``sgm_offset_1``, ``sgm_offset_16_full_rate``,
       ``sgm_offset_127``, ``sgm_offset_128_full_rate``,
       ``sgm_offset_240_d16``, ``sgm_offset_160_d64`` and
       ``sgm_width_below_offset``
     - Left and right results against the testbench's own model of the rules
       in whole disparities. Every winner and code lies in the window, a
       pixel with ``x < o`` is invalid with confidence 0, the right results
       come in raster order with ``min(o, W)`` invalid ones at the end of each
       row, and the full-rate frames at 128 levels (``o`` = 16, 127 and 128)
       must take a group in every cycle. The SGM frames take their path sums,
       selection and right view from the reference model through DPI at the
       frame's offset
   * - ``unit-post``
     - ``offset_1``, ``offset_16_wide`` (1280 by 16), ``offset_16_rows``
       (48 by 96), ``offset_128``, ``offset_128_median_off``, ``offset_160``,
       ``offset_240``, ``offset_240_wide``, ``offset_239_lr_off``,
       ``offset_200_slow``, ``width_at_offset``, ``width_below_offset``,
       ``width_240_offset_240``, ``width_128_offset_200``, aborts at ``o`` =
       96 and 160, a reset at ``o = 64`` and the frames after them
     - Both planes against the testbench's model of the output rule and the
       median, with whole disparities up to 255 and the right results of
       pixels ``W - o`` to ``W - 1`` invalid with any value. The number of
       left results released at once must be ``H min(o, W)``

``tb_sel`` has seven cover points of the offset: a pixel without a candidate,
a winner at ``o`` and one at ``o + D - 1`` at a nonzero offset, a pixel whose
window reaches left of column 0, a refined pixel at an offset, an unreached
right pixel, and a row without a reached right pixel. A run fails when one of
them is never hit, as for its other cover points.

Proof of the right-column delay
-------------------------------

``make formal`` includes ``formal/vagg``. Its harness drives
``tmk_vagg_delay`` at 8 entries of 4 bits with any sequence of resets,
flushes, offsets from 0 to 7, codes and input gaps, the offset held within a
frame. It watches one step, picked freely, and requires that the step ``o``
steps later gets its codes, that the codes go through unchanged at ``o = 0``,
and that ``ready`` is never low two cycles in a row outside a reset.

.. list-table::
   :header-rows: 1

   * - Target
     - Engine
     - What it runs
   * - ``formal-vagg-prove``
     - abc pdr
     - The properties above, unbounded
   * - ``formal-vagg-cover``
     - smtbmc boolector, depth 24
     - A watched step read back at ``o = 1`` and at ``o = 7``
   * - ``formal-vagg-sim``
     - Verilator
     - The same checks as concurrent assertions, with the assertions of
       ``tmk_vagg_delay``, for 200,000 random cycles at 8 entries of 4 bits
       and 50,000 at the shipping 256 entries of 744 bits

The proof covers the order of reads and writes in the RAM for every offset of
its size. The lane write, the masking by position and the rotation of
``tmk_vagg`` are checked in ``unit-agg`` only. The run times of the three
targets in a ``make formal`` run beside other builds were 13 s, 2 s and 1 s.

Throughput and accuracy at an offset
------------------------------------

The specification keeps both throughput limits at every search offset, so the
two strips of `Targets`_ run at ``o = 128`` as well
(``offset_throughput_identity`` and ``offset_throughput_vertical``) on scenes
with disparities from 128 to 255. On 0da88c1 they measured 7.971 cycles per
pixel for both, against limits of 8.5 and 10.

The accuracy limits of the specification hold at ``o = 0``. At ``o = 128`` the
accuracy scenes are rendered with every disparity 128 levels larger
(``accuracy_scenes(128)``, a disparity base of 128 in the renderer) and run
with every other register at its reset value. The figures are reported beside
the 6% limit and beside the double model at the same offset, and a miss fails
nothing. ``make model-accuracy-offset`` runs both models and fails only when
the frames are not the shifted scene set at that offset. It is not part of
``make ci``.

.. list-table:: Accuracy scene set with a disparity base of 128 at ``o = 128``, percent of the non-occluded pixels (``make model-accuracy-offset``)
   :header-rows: 1
   :stub-columns: 1

   * - Scene
     - Fixed-point bad
     - Fixed-point invalid
     - Fixed-point strict
     - Double bad
     - Double invalid
     - Double strict
   * - slanted
     - 0.55
     - 2.64
     - 3.19
     - 0.60
     - 2.55
     - 3.15
   * - steps
     - 0.56
     - 1.80
     - 2.37
     - 0.62
     - 1.76
     - 2.38
   * - periodic
     - 10.43
     - 74.44
     - 84.87
     - 9.92
     - 75.93
     - 85.85
   * - flat
     - 7.03
     - 20.72
     - 27.75
     - 7.00
     - 20.56
     - 27.56
   * - pooled
     - 4.64
     - 24.89
     - 29.54
     - 4.53
     - 25.19
     - 29.73

The fixed-point model's pooled bad rate of 4.64% lies below the 6% of
``o = 0``, 0.11 points above the double model, and its invalid share 0.30
points below the double model's. The shifted set counts fewer pixels
(156,298 non-occluded against 275,217 at ``o = 0``), because every pixel whose
match falls left of column 0 is occluded and none left of column 128 counts,
so the two sets are not the same pixels. ``offset_accuracy_o128`` measures
the block on the same set and prints the block's rates beside the 6% limit and
the double model's. On 0da88c1 the block equalled the fixed-point model on
every pixel, with the pooled figures of the table above.

Cover points of the offset
--------------------------

No bin of ``dv/harness/tmk_tb_cover.sv`` reads the offset yet. The facts that
the harness passes in follow the window, so ``refine_at_zero`` and
``refine_at_top`` count a winner at ``o`` and at ``o + D - 1``, and
``left_of_column_zero`` a pixel whose window reaches left of column 0. Bins of
their own are planned for a correct frame at ``o = 0``, at an offset from 1 to 127 and at
128 or above, for a pixel without a candidate, a winner at each end of the
window at a nonzero offset, a right pixel that no left pixel reaches, a frame
with ``W <= o``, and a right flag set on a matched right pixel at an offset.
Until they exist, these cases are checked by the rows, the unit testbenches
and the model tests above but not counted by ``make coverage``.

Random draws
============

``--randomize`` draws the size (16 to 192 columns, 16 to 64 rows), the range
(16 to 128 levels), the scene and every register setting from the seed. A
``--width`` or ``--ndisp`` on the command line is kept instead of drawn. Half
the draws turn the uniqueness test off, four in ten draw a ratio of 1 to 63
and one in ten a ratio of 64 to 255, because a strict ratio leaves almost no
pixel valid. The margin floor is drawn apart from the ratio. Three draws in ten
turn the margin test off, five draw a floor of 1 to 64 and two a floor of 65 to
255, because a floor above 64 leaves few pixels valid. The floor is drawn after
every other setting, so a seed draws the same frame as before the margin test
existed except for its floor. The mesh of each camera is drawn with fixed weights out of ten,
so that most frames keep most of their pixels valid:

.. list-table::
   :header-rows: 1

   * - Mesh
     - Weight
   * - identity
     - 3
   * - radial
     - 3
   * - vertical (shift 0 to 40 rows)
     - 2
   * - outside
     - 1
   * - extreme
     - 1

Every compared frame prints its valid share (the model's valid pixels over
W x H), so a draw that left little to compare shows in the log.

Cover points
============

Every test prints one ``cover:`` line with the counts below. A test with the
``random`` memory mode and at least 64 read bursts fails without an AR and a W
stall, without two reads outstanding at once, or without interleaving and
reordering. A test with the ``fixed`` mode and at least 64 read bursts fails
with fewer interleaved R beats than one per 16 read bursts, or without a burst
completing ahead of an older one, so the throughput strips are measured with
interleaved read data. A ``page`` layout test fails unless both the disparity
plane and the confidence plane have a burst split at a 4 KB boundary, because
each plane has its own bursts. An error test fails when no error response was
given, and a test with ``--aw-after-w`` fails when no W beat was accepted ahead
of its AW.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Reached by
   * - AR, AW and W held by a low READY
     - every ``random`` and ``fixed`` test
   * - R beats of two bursts interleaved, and a burst completing before an older one
     - every ``random`` and ``fixed`` test with overlapping reads
   * - Reads outstanding at once (the largest number is printed, up to 16)
     - every frame test
   * - All 16 read IDs in flight, with an R beat interleaved and a burst completing ahead of an older one in those cycles
     - ``read_limit_*`` (checked in every frame), printed in every test
   * - An R error, a B error and an ABORT that stop the requests while all 16 read IDs are in flight
     - ``read_limit_error_read``, ``read_limit_error_write`` and ``read_limit_abort`` (checked), printed in every test with such an event
   * - W beat accepted before its AW
     - ``path_aw_after_w`` (checked). Printed only elsewhere, because there the block decides the order
   * - Write burst ending on a 4 KB boundary inside a row, counted for the disparity plane and for the confidence plane
     - ``path_page_edge_strides`` and ``random_draw_103`` (checked for both planes), the 1280-wide tests and several random draws
   * - Error response given, with the next START pending
     - ``err_*``
   * - ``STATUS`` PENDING, HOLD and ABORTING observed, OVERRUN set
     - ``regs_*`` (checked, so a miss fails)
   * - Reset with reads or writes in flight
     - ``reset_port_mid_frame`` (the queues at the reset are printed)
   * - ARVALID waiting and reads outstanding at an ABORT
     - ``skid_abort_*`` (checked per round, see below)
   * - Write bursts open at once (the largest number is printed)
     - ``wr_b_delayed_far`` (checked, at least two)
   * - AWVALID, WVALID and a due B response met by a hold pattern
     - ``wr_hold_patterns`` (checked per channel)
   * - AWVALID waiting and W beats owed at an ABORT
     - ``skid_abort_write_owed`` (checked per round)
   * - Reset with a write burst part way through its W beats, or with B responses owed
     - ``reset_port_w_mid_burst``, ``reset_port_b_owed`` (checked)

Line and branch coverage
========================

``make coverage`` counts the lines and branches of each unit and fails below
90% of either. It runs the list without the six 1280 by 96 throughput strips
(four at offset 0 and the two at offset 128), which take about eight minutes
each under coverage. Code under ```ifndef SYNTHESIS`` holds only assertions
and is not counted. With the search offset the list reaches 1,942 of 1,942
lines and 1,122 of 1,122 branches, in about 21 minutes on three jobs beside
other builds.

Nine points are excluded, each with its reason in
``dv/coverage/exclusions.txt``. Six are branches that end in
``return``, which Verilator 5.052 does not count: five in ``tmk_regs`` and the
weight-table lookup in ``tmk_pkg``, which both weight parts of ``tmk_cwgt``
call. These functions are exercised by ``regs_reset_values`` and by every
compared frame. The other three are points that no legal configuration reaches in
simulation: a frame height below the window reach in ``tmk_lbuf_ring``, an
implicit else in ``tmk_sel_finish`` whose condition holds in every stage, and
the guard for an offset of -4 in the census point selection of
``tmk_cwgt_census``. That guard is evaluated in simulation only for used
points, which the configuration check keeps in [-3, 3], and
``census_unused_points`` fills the unused points with every offset outside that
range.

Functional cover groups
=======================

The corner cases of the block are covergroups in
``dv/harness/tmk_tb_cover.sv``, a module bound into ``tmk_tb`` in every harness
build. ``make coverage`` builds the harness with ``--coverage-user``, so the
bins land in the same coverage data files as the line and branch points, and
runs the list without the two throughput strips.
``tools/coverage_report.py`` reads the merged file, prints every bin with its
count, and fails when a bin of ``dv/coverage/cover_bins.txt`` is empty or
missing, when the data holds a bin that the list does not name, or when any
line of the file does not parse.

Bins of ``sequencing_cover`` are sampled at every completed APB read, from the
port alone, so they are reached only when the harness reads ``STATUS`` in the
right cycles. Bins of ``frame_cover`` are sampled once for every frame that
passed all its checks (compared with the model, written exactly once, counters
right). Facts that only the block could see are computed in the harness from
the reference model's planes and passed in through the exported function
``tmk_cover_frame``. The recovery bins combine both sides. The module counts
error responses by response code and resets at the port, and a bin is hit when
a correct frame follows such an event. Every sampled frame also prints a
``frame cover:`` line with its facts, so the bins a test reaches can be read
from its log in any build.

.. list-table::
   :header-rows: 1

   * - Bin
     - Hit when
     - Source
     - Directed tests that reach it
   * - ``left_of_column_zero.would_win``
     - For a pixel with ``x < D-1``, a level beyond ``dmax = x`` has a lower
       ``H`` than the winner
     - model (sums of every level at each pixel with ``x < D-1``)
     - ``path_left_edge_d128`` and most frame tests
   * - ``gray.uniform``
     - Each rectified plane (``YL``, ``UL``, ``VL`` and ``YR``) holds a single
       value, so every cost ties
     - model
     - ``path_gray_uniform``, ``conf_gray_ties``
   * - ``uniqueness_tie.failed``
     - The uniqueness test is on and some pixel fails it with ``C1 = C2``
     - model
     - ``conf_gray_ties``, ``conf_flat_ties``
   * - ``margin_over_ratio.failed``
     - The uniqueness test is on and some pixel passes it but fails the margin
       test
     - model
     - ``conf_margin_floor``, ``conf_gray_margin``
   * - ``disparity_page_split.seen``, ``confidence_page_split.seen``
     - A write burst of the disparity plane, or of the confidence plane, ends
       on a 4 KB boundary before its row ends
     - port, then harness
     - ``path_page_edge_strides``, ``random_draw_103``,
       ``path_1280x48_d128_random``
   * - ``refine_at_zero.seen``, ``refine_at_top.seen``
     - REFINE is on and some pixel's winner is 0, or ``D-1``
     - model
     - ``refine_range_ends`` (0), ``refine_top_of_range`` (both)
   * - ``outside_by_policy.seen_x_replicate``, ``seen_x_invalid``
     - Some sample of either camera lies outside its source, under each
       outside policy
     - model
     - ``mesh_outside_*``, ``mesh_extreme_*``
   * - ``read_error_recovery`` ``slverr``, ``decerr``, ``exokay``
     - A correct frame follows an R beat with that response
     - port, then harness
     - ``err_read_slverr``, ``err_read_decerr_pending``, ``err_read_exokay``
   * - ``write_error_recovery`` ``slverr``, ``decerr``, ``exokay``
     - A correct frame follows a B response with that response
     - port, then harness
     - ``err_write_slverr_pending``, ``err_write_decerr``, ``err_write_exokay``
   * - ``reset_recovery.seen``
     - A correct frame follows a reset that met bursts outstanding at the port
     - port, then harness
     - ``reset_port_mid_frame``, ``reset_port_wide_reads``
   * - ``level_class`` ``d16``, ``d32_to_d112``, ``d128``
     - A correct frame at 16, 32 to 112, or 128 levels
     - harness
     - ``path_16x16_d16``, ``path_80x48_d48``, ``path_left_edge_d128``
   * - ``left_right_median``, four crosses
     - A correct frame with the left-right check off or on, crossed with the
       median off or on
     - harness
     - ``path_*``, ``median_only``, ``lr_default_threshold``,
       ``full_reset_configuration``
   * - ``pending_start.seen``
     - A read of ``STATUS`` shows BUSY and PENDING
     - port
     - ``path_back_to_back_reconfig``
   * - ``held_start.seen``
     - A read of ``STATUS`` shows HOLD
     - port
     - ``regs_records_hold``
   * - ``start_overrun.seen``
     - A read of ``INT_STATUS`` shows OVERRUN
     - port
     - ``regs_overrun_pending``

SGM bins
--------

``sgm_cover``, in the same module, reads the signals of ``tmk_sgm`` and its
path modules inside ``tmk_top``. These are internal facts that the ports
cannot show, and they are sampled in every harness build.

.. list-table::
   :header-rows: 1

   * - Bin
     - Hit when
   * - ``frame_mode.asw``, ``frame_mode.sgm``
     - The last group of a frame leaves ``tmk_sgm`` in that mode
   * - ``start_column_first.seen``, ``start_column_last.seen``,
       ``start_row_first.seen``
     - The first group of a pixel in column 0, in column ``W-1`` or in row 0
       is taken, where paths start again from ``C``
   * - ``left_back_to_back.seen``
     - The first group of a pixel other than column 0 is taken in the cycle
       after the last group of the pixel before, the tightest case of the
       left-path loop
   * - ``prefetch_queue_full`` ``path1``, ``path2``, ``path3``
     - The prefetch queue of that upper path becomes full
   * - ``write_queue_full`` ``path1``, ``path2``, ``path3``
     - The write queue of that upper path becomes full

All twelve bins are in ``dv/coverage/cover_bins.txt``, so ``make coverage``
fails when the SGM rows of the list leave one empty. Which tests reach them
has not been read from a coverage run yet.

Formal proofs
=============

``make formal`` runs SymbiYosys on the four blocks where ordering and
ownership matter most, the read tracker at its shipping size, the line-buffer
ring at three small ones and, for one property, at the aggregation ring's own
size, the path memories of SGM mode at a small frame, and the right-column
delay of the search offset at 8 entries (see `Proof of the right-column
delay`_), and eqy on the mutant table rows that survive their tests (one
of them still as a SymbiYosys miter). A SymbiYosys miter also takes the
frame-end fault of `Frame end after both planes`_. Every proof is unbounded. A
proof that ends undecided or runs past its time limit fails the target. The
prove and cover targets of ``formal/rd``, ``formal/lbuf``, ``formal/sgm`` and
``formal/vagg`` then print the
engine, the result and, for a cover task, the step at which each cover was
reached. ``tools/sby_result.py`` reads these from the status and log that sby
wrote for that run, and the target fails if they cannot be read.

.. list-table::
   :header-rows: 1

   * - Target
     - Design and size
     - Engine
     - What is proved
   * - ``formal-rd-prove``, ``formal-rd-cover`` and ``formal-rd-sim``
     - ``tmk_rd`` with sixteen read IDs, reset and abort free after the first
       cycle, no address, tag or data bit tied
     - smtbmc bitwuzla 2-induction, yices covers to depth 40, and the same
       checks as concurrent assertions in Verilator for 1,000,000 random cycles
     - The AR and R rules of the read tracker in ``formal/rd``, with R beats
       assumed only for outstanding IDs and LAST on the last beat, and no beat
       from before a reset delivered after it
   * - ``formal-lbuf-prove``
     - ``tmk_lbuf_ring`` at 3 by 5 pixels on 4 banks, window reach 1, row pad 1,
       frame pad 2, pixel period 2
     - abc pdr
     - Any sequence of resets, frame starts, aborts, input gaps and output
       stalls. Every step comes in raster order with the right row, column, pad
       and last flag, and none comes outside a frame. Every real step reads
       each row of its window from the current frame at its own column. No word
       is taken outside a frame. A frame offered words and steps in every cycle
       ends within 43 cycles of its start, and a running frame offered both never
       goes 4 cycles without taking a word or a step. The ring's own invariants
       (writer lead, no overwritten or unwritten row read, read spacing, one
       bank access a cycle, positions inside the frame) are proved too.
   * - ``formal-lbuf-cover``
     - the same, with words and steps at full rate
     - smtbmc boolector, steps 86 to 95
     - Two whole frames, a whole frame after a frame start that dropped words
       already in the ring, and a whole frame after an abort that did
   * - ``formal-lbuf-census-prove``
     - ``tmk_lbuf_ring`` at 2 by 9 pixels on 8 banks, window reach 3, row pad 3,
       frame pad 0, pixel period 2
     - abc pdr
     - The properties of ``formal-lbuf-prove``, with a frame at full rate
       ending within 72 cycles of its start
   * - ``formal-lbuf-census-cover``
     - the same, with words and steps at full rate
     - smtbmc boolector, steps 76 to 78
     - One whole frame, and a whole frame after a frame start or an abort that
       dropped words already in the ring
   * - ``formal-lbuf-agg-prove``
     - ``tmk_lbuf_ring`` in the shape of the aggregation ring (banks twice the
       reach plus 2, row pad 0, frame pad equal to the reach) at 2 by 9 pixels
       on 8 banks, window reach 3, frame pad 3, with a pixel period from 2 to 8
       taken at each frame start, and words of one watched bit
     - abc pdr
     - The properties of ``formal-lbuf-prove`` except the frame bound, with a
       running frame offered words and steps never going 4 cycles plus its
       period above 2 without taking a word or a step
   * - ``formal-lbuf-agg-cover``
     - the same, with words and steps at full rate
     - smtbmc boolector, steps 52 to 54
     - One whole frame, and a whole frame after a frame start or an abort that
       dropped words already in the ring
   * - ``formal-lbuf-agg-bound``
     - ``tmk_lbuf_ring`` at the aggregation ring's 32 banks, window reach 15,
       row pad 0 and frame pad 15, on 2 by 33 pixels
     - smtbmc yices, k-induction at depth 184
     - A frame at pixel period 2 offered words and steps in every cycle ends
       within 180 cycles of its start. Every other assertion is removed
       before the proof.
   * - ``formal-sgm-above-prove``, ``formal-sgm-left-prove``,
       ``formal-sgm-right-prove``
     - ``tmk_sgm_path`` for paths 2, 1 and 3 with memories of 2 columns at the
       shipping 128 levels, frames of 2 by 3 pixels at 32 levels
     - abc pdr
     - Any sequence of resets, frame starts, aborts, ASW and SGM frames and
       input gaps, with groups taken only while ``ready_o`` is high, in
       raster order. No read of a path word or a minimum finds its write of
       the row above still queued, no write replaces a word before the row
       it serves has read it, every access lies in an SGM frame, inside the
       frame's columns and the words of its levels, and a running frame
       never holds ``ready_o`` low for 16 cycles
   * - ``formal-sgm-above-words-prove``, outside ``make formal``
     - ``tmk_sgm_path`` for path 2 at 2 by 3 pixels and 48 levels
     - abc pdr
     - The properties of ``formal-sgm-above-prove`` with two words a column
   * - ``formal-sgm-above-cover``, ``formal-sgm-left-cover``,
       ``formal-sgm-right-cover``
     - the same
     - smtbmc boolector, steps 0 to 63
     - Two whole frames, and a whole frame after a frame start or an abort
       that dropped groups already taken
   * - ``formal-equiv-m022``, ``formal-equiv-m024``, ``formal-equiv-m027``,
       ``formal-equiv-m040``, ``formal-equiv-m041``
     - ``tmk_rd``, ``tmk_cwgt_census`` and ``tmk_hagg`` (its lanes as black
       boxes) at the shipping configuration, the left ``tmk_tcache_tag`` at a
       2 KB cache with the shipping 4 ways, and ``tmk_hagg_lane`` at the two
       parameter sets that ``tmk_hagg`` uses there (eight groups for the
       disparity lanes, one for the weight lane)
     - eqy, sby smtbmc bitwuzla 1-induction on one partition (m022, m024,
       m027, m040), sat temporal induction on each register stage (m041)
     - The mutant equals the original on every output in every cycle from
       reset, where the beat payload of ``tmk_rd`` counts only under its
       valid. m027, m040 and m041 read the same logic in both copies once
       ``SYNTHESIS`` is defined, as synthesis reads it, so the assertion blocks
       are left out.
   * - ``formal-equiv-m010``, ``formal-equiv-m050``
     - ``tmk_mesh_column`` and ``tmk_mesh_fetch`` (camera 0) at the shipping
       configuration, with a column popped only while it is valid and the
       width held to 1280 until the first frame start
     - eqy, sby abc pdr on the partitions that read the changed register, sat
       temporal induction on the other partitions of m010
     - The mutant equals the original on every output from reset, where a
       payload counts only in the cycles its valid defines it
   * - ``formal-equiv-m014``
     - ``tmk_post_lr`` at the shipping history and delay depth of 256, with no
       left result before the first frame start and equal starting contents in
       the storage without reset
     - SymbiYosys miter, smtbmc bitwuzla 1-induction with the delay RAM mapped
       to registers, 77 s and 1.2 GB beside a layout run
     - The mutant equals the original on every output in every cycle from
       reset. The invariant states that every register of the two copies
       agrees, except ``x_q`` before the first frame start, while the delay
       FIFO is empty.
   * - ``formal-equiv-m069``
     - ``tmk_burst_beats`` of ``tmk_pkg`` alone, on free inputs
       (``formal/equiv/tmk_burst_beats_env.sv``)
     - eqy, sat on one combinational partition
     - The mutant returns the original's burst length for every page beat and
       every count of beats left, so ``tmk_post_plane`` and
       ``tmk_mesh_fetch``, which call it, are unchanged.
   * - ``formal-equiv-frame-end``
     - ``tmk_post_write`` and its frame-end fault with the two
       ``tmk_post_plane`` packers of ``tmk_post`` at their shipping sizes,
       frames of 16 to 1280 by 16 to 800 pixels, with pixels, addresses, AXI
       readies and responses free
     - SymbiYosys miter, smtbmc bitwuzla 1-induction, 69 s beside a layout
       run
     - The fault equals the original on every output in every cycle from
       reset. The invariant states that every register of the two write
       managers agrees, that the outstanding count equals the AWs not yet
       answered, and for each packer in a frame, that the beats queued and
       not yet claimed follow from the raster position of the next pixel and
       the packer's row and beat index.

The path-memory harness (``formal/sgm/tmk_sgm_path_proof.sv``) drives
``tmk_sgm_path`` as ``tmk_sgm`` does and watches the ports of its two RAMs. For
every word and every minimum it keeps one bit, set by a write and cleared by a
read, and cleared at each frame start. A read must find the bit set and a
write must find it clear, except in the columns that the path never reads
(column ``W-1`` of path 1 and column 0 of path 3). Row 0 reads nothing and the
last row writes nothing, so within a frame every used word sees a write, a
read, a write and so on, which is the order of the specification. An access in
the cycle of a frame start belongs to the frame that ends there and is not
checked. The frame configuration is free at each frame start and held
otherwise, and the costs and penalties are free in every cycle, because they
reach only the data path, which Yosys drops with every property reading only
control.

``tmk_sgm_path`` takes its group index width from the package and stops
elaboration at any other level count than 128, so the memories keep four words
a column and only the frame is small. Frames of 2 columns, 3 rows and 32
levels (one word a column) are where abc pdr proved every path within minutes,
in 115 to 236 s for path 2, 27 to 81 s for path 1 and 21 to 24 s for path 3 in
three runs of the targets on a shared machine, and the covers took 76 to 152 s.
``formal-sgm-above-words-prove`` takes path 2 to 48 levels, two words a column
with one group in the second, and is left out of ``make formal``. It
passed in 840 s in a trial run, and through the target in 2,582 s and 1,144 s
on a busier machine. Trials of path 2 at 4 columns and 128 levels (16 minutes), at 2
columns with 32 to 128 levels (9 minutes) and with free frame sizes of 2 to 4
columns, 1 to 3 rows and 16 to 128 levels (23 minutes) did not finish and were
stopped, so frames wider than 2 columns, more than two words a column and
frame sizes that change between frames are checked only in simulation.
``formal-sgm-sim`` runs
the same checks as concurrent assertions, with the assertions of
``tmk_sgm_path``, in Verilator for 300,000 cycles per path at 2 to 4 columns,
1 to 3 rows and 16 to 128 levels, with new penalties at every frame start,
also when a frame restarts with vectors in flight, and the same order is asserted in
``tmk_sgm_path`` itself in ``unit-sgm`` and every SGM top-level test. Two
faults planted in a scratch copy show that the checks fire: reads that do not
wait for the writes of the row above fail the minimum read check at step 3 of
a bounded run, and path 1 writing its own column at once, without the held
vector, fails at step 11. In simulation the second also fails
``formal-sgm-sim`` and the first stops on an assertion of
``tmk_sgm_prefetch``.

eqy matches the nets of the two copies by name and cuts both at the matched
nets into partitions, each proved with its inputs shared. It reads the
original with unknown initial values, so an output counts from reset, and a
register without reset counts from its first write. When a mutant changes a
reset value (m010, m014, m022, m050), we take the register and the nets
computed from it out of the matching, so that the register sits inside every
partition that reads it. Where the changed value hides behind an idle state
(m010, m050), that partition needs an invariant that no depth of induction
finds, because the block can stay idle for any number of cycles, and abc pdr
finds it. The rules that tell both copies how they are used (a payload masked
under its valid, an input held to its specified range, the 2 KB cache) sit in
small wrappers in ``formal/equiv`` that both copies share. The mutated copy is
written by ``formal/equiv/mutate.py`` from the row of the mutant table.

m014 stays a miter. In eqy its invariant needs the control of the delay FIFO
in one partition with ``x_q``, and abc pdr did not finish that partition in
ten minutes at a depth of 16. ``m014.sby`` maps the delay RAM to registers
(``memory_map``) before the proof. Run by hand at the shipping depth with the
RAM as an array, the same induction took 510 s.

The cache of m024 is kept at 2 KB to keep ``make formal`` short. At the
shipping 16 KB, ``make formal-equiv-m024`` passed in 540 s (275 s of processor
time, 626 MB in its largest process) beside a layout run, against 32 s (23 s,
126 MB) at 2 KB.

The frame-end fault is no row of the mutant table, because that table holds
only the rows that the script drew. ``mutate.py`` writes it from the file,
line and text given in ``formal/equiv/formal.mk``. It is a miter because the
partition of ``active_q`` in eqy would see the done flags of the packers as
free inputs, and the invariant that ties them together multiplies row counts
by row lengths, which the miter states. One pair of packers serves both copies,
driven by the original, because the proof shows that the fault drives the same
value on every packer input. The proof assumes three rules, each stated with
its reason in ``formal/equiv/tmk_post_write_equiv.sv``. The shadow changes
only at frame start and only to a set that passed the launch check, a B
response comes only in a cycle after the AW handshake of its burst (AXI4), and
a beat is popped only once its burst was taken (the packer's own assertion).
The harness's memory model keeps the AXI4 rule and checks it on itself in
every test (see `Memory model`_).
The left-right check and the median are left out, and the pixel stream is
free. Without the AXI4 rule the induction fails, and B responses in the cycle
of their AW handshake make the fault visible (see `Frame end after both
planes`_).

Each word written into the ring carries its row, its column and an epoch bit
that is a free input at each frame start. A location that was never written in
the current frame can therefore hold either epoch, and a read that returns it
fails the window check on some input sequence.

The aggregation tasks shrink each word to one bit, so that a bank location
holds one bit of state instead of a whole tag. At each frame start the harness
also takes a free watched row and column. The word written there is the epoch,
and every other word is its complement. A read of the watched location must
return the epoch, and reads of other locations are not checked. Every window
row that clamps onto the watched row reads that row's bank, so one comparison
covers the whole window. A read that returns a wrong word (another row's,
another column's, an older frame's or one never written) fails on the input
sequence that watches that location, with the epoch chosen against the stale
word, so the check is as strong as the tag comparison. In a scratch copy of
``tmk_lbuf_ring`` that writes each row into the next bank,
``formal-lbuf-agg-prove`` failed the window check at step 11 and
``formal-lbuf-agg-sim`` failed it in the first frame.

The frame bound is split off for the aggregation ring. From a frame start at
full rate the ring runs one fixed sequence whatever it held before, so the
bound is k-inductive at a depth just above the frame length, and it needs only
the control, because Yosys drops the banks and the word path once the other
assertions are removed. ``formal-lbuf-agg-bound`` therefore proves it at the
full size, which abc pdr did not manage for the other properties.

The ring's properties are written twice in ``rtl/tmk_lbuf_ring.sv``, as
concurrent assertions that run in ``unit-lbuf`` and every top-level test, and
as immediate assertions in its ``FORMAL`` block for Yosys. The step order,
window data and progress checks of the proof harness are also written as
concurrent assertions, which ``formal-lbuf-sim`` and, at the census size,
``formal-lbuf-census-sim`` run in Verilator for 200,000 cycles of random
resets, frame starts, aborts and stalls. ``formal-lbuf-agg-sim`` runs the
harness of the aggregation tasks at the aggregation ring's own size (32 banks,
reach 15, 2 by 33 pixels) for 1,000,000 cycles, with a random pixel period from
2 to 8 and a random watched location at each frame start, and with frame starts
ten times rarer, so that the longer frames still end. In simulation
``unit-lbuf`` checks the same steps and data against its behavioural model.

The census-size ring proof did not converge at 3 columns in an hour. At the
aggregation ring's own size only the frame bound is proved, and only at pixel
period 2, because a frame at period 8 takes 569 cycles instead of 179. The
window, order and position properties there are simulated, and proved at 8
banks and reach 3. That reduction keeps the row pad of 0, a frame pad equal to
the reach, two banks more than the window and the wrap of the writer onto a
bank still in use, but it leaves out the 5-bit bank index, the writer lead of
17 rows and a window of 31 rows. Trials at pixel period 2 outside
``make formal`` did not fit the three minutes of one core that we allow each
new task: at 32 banks abc pdr had proved 9 of the 21 assertions after about 2
minutes of CPU time, with the window still checked row by row, and at 16 banks,
reach 7 and 2 by 17 pixels 20 of 21 after 4 minutes 16 seconds. Both were
stopped. A bounded run at 32 banks (abc bmc3) reached depth 37 in about 100
seconds, short of the 99 cycles from a frame start at full rate to the writer's
first wrap, and was stopped as well. So was a trial of the frame bound at every
pixel period on 8 banks, with the bound growing by 17 cycles a period step
(k-induction to depth 154), after 2 minutes of CPU time in its base case at
step 119. The barrel rotation of ``tmk_lbuf`` sits outside the ring, because
the harness picks bank ``row mod Banks`` itself, so it is checked only by
``unit-lbuf`` (for example in its 16 by 48 frame). Wider frames are checked
only in simulation.

The ring covers run at full rate and search only the last steps before their
depth. A cover once reached stays reachable, so none is missed, but its trace
is not the shortest.

The read-tracker proof assumes the port-reset rule of the specification, that a
client holds a request until it is taken unless the frame aborts. The skid
buffers do this, which is checked only in simulation. It also assumes that the
memory returns beats only for outstanding IDs, with LAST exactly on the last
beat, as AXI4 requires. The specification defines no response to a beat that
breaks this. Reset is taken at whole clock cycles, and the arbitration order
between clients is not proved.

Mutants
=======

``make mutants`` applies each run row of ``dv/mutants/table.tsv`` to a copy of
the tree and runs the row's test, which must fail. Of the 83 rows, 66 are
killed by their tests, one is waived (m092, see `Search offset rows`_) and
seven are removed. Nine are proved equivalent by the ``formal-equiv-*``
targets above: m010 (with a column popped only while it is valid), m014, m022,
m024, m027, m040, m041, m050 and m069. m014 holds only under the frame
contract, because a left result offered before any frame start, which the
block never produces, tells it apart, and since the search offset its test
also kills it, through the position-counter assertion of ``tmk_post_lr``
before the first frame start. The
results of m001 to m068 come from the CI run that the README reports. m069 to
m072 were drawn later and run on their own, one row at a time, with
``MUTANT_ROWS="m069 m070 m071 m072" MUTANT_JOBS=1 make mutants``. m073 to
m081 were run on their own in the same way, two rows at a time, and m082 to
m085 one row at a time (see the subsections on SGM mode and on package
constants below).

Three of these proofs say less than the others. m027 and m040 change logic
that only the assertions read (the row-length counter of ``tmk_cwgt_census``
and the expected group of ``tmk_hagg``). Synthesis leaves that logic out, so
their proofs show that the synthesized design is unchanged, not that the
assertion still checks. Under m027 the row-length assertion is never armed in
simulation. m041 turns an ``||`` into ``&&`` in the configuration check of
``tmk_hagg_lane``. The check is false at the shipping parameters with either
operator, so the proof covers those parameters only. The mutant would let a
stage count other than five through elaboration, which the original rejects.

Assertion logic is run like any other line. m030 sets the row-seen flag of the
row-length counter at frame start instead of clearing it, and the row-length
assertion of ``tmk_cwgt_census`` fails at the first column of the first frame
in ``unit-lbuf``, which kills it.

Six rows are kept as removed and are not run, because their lines went with
the shared FIFOs (m001, m004, m011, m016, m025 and m029). A row leaves the run
only if it does not build or its line is gone. ``tmk_regs`` has five rows
(m058 to m062). Their seed, 262, was not the first one tried: it was picked
among 58 to 300, before any row ran, because its five lines fall in five parts
of the unit's behaviour where nearby seeds drew mostly reset values and APB
read lines. The requirements ask for lines drawn once, so these five rows are a
chosen draw, not a blind one. ``tmk_vagg`` has three live rows and
``tmk_hagg`` five. Rows keep their numbers when
their line moves to another file: m015 and m063 now lie in ``tmk_vagg_issue``,
m040 and m065 in ``tmk_hagg_slot``, and m066 stays in ``tmk_hagg``. m065, a
reset value in ``tmk_hagg_slot``, is killed only by an assertion of
``tmk_hagg_slot``, not by a comparison of ``unit-agg``.

Package functions
-----------------

``tools/mutants_draw.py`` offers the function bodies of ``tmk_pkg``, each under
the unit whose test runs its rows. The colour and weight functions go with
``tmk_cwgt`` (``unit-lbuf``), and ``tmk_burst_beats`` goes with ``tmk_post``
(``unit-post``), although ``tmk_mesh`` calls it too. The package offers six
lines, three of them control, and m069 to m072 were drawn from them with
``--files rtl/tmk_pkg.sv --count 4 --seed 69``, two of each kind. The time is
the wall time of the row alone on a machine shared with a layout run.

.. list-table::
   :header-rows: 1

   * - Row
     - Function and fault
     - Test
     - Result
     - Time
   * - m069
     - ``tmk_burst_beats``, row limit ``<`` widened to ``<=``
     - ``unit-post``
     - survives, proved equivalent by ``formal-equiv-m069``
     - 28 s
   * - m070
     - ``tmk_weight_code``, table-end test forced false, so every weight is 0
     - ``unit-lbuf``
     - killed (MISMATCH of ``tb_lbuf`` on the first column packet)
     - 116 s
   * - m071
     - ``tmk_burst_beats``, ``256 - page_beat`` turned into ``256 + page_beat``,
       so no burst stops at a 4 KB boundary
     - ``unit-post``
     - killed (4 KB assertion of ``tmk_post_plane``)
     - 25 s
   * - m072
     - ``tmk_absolute_difference``, ``a - b`` turned into ``a + b``
     - ``unit-lbuf``
     - killed (MISMATCH of ``tb_lbuf`` on the first column packet)
     - 113 s

m069 changes the outcome of the comparison only at exactly 16 beats left,
where both copies return 16, so no test can kill it. Its proof takes the function on
free inputs instead of one caller, which covers ``tmk_post_plane`` and
``tmk_mesh_fetch`` at once. m071 is stopped by the assertion in the design
before the testbench sees the AW. In a run by hand of the same build with
``+verilator+noassert``, the AW check of ``tb_post`` stopped it two cycles
later.

The colour distance is now reached by m043 and m072, the weight lookup by m070
and the burst-length function by m069 and m071. Two package lines have no row,
the 4 KB comparison of ``tmk_burst_beats`` and the weight code past the end of
the table. Because the package lines are candidates, a draw without
``--files`` picks other lines for a given seed than it did before the package
was offered. The rows in the table do not change.

Nearly all of each row's time is the build of its testbench, because the
mutated runs stop at their first error and m069 runs the two seeds of
``unit-post`` in about a second. The four rows add about 280 s of row time to
``make mutants``, about 70 s of the stage when four rows run side by side as
in CI, and more if a ``tb_lbuf`` build is the last to start.

SGM mode
--------

The SGM rows run ``unit-sgm`` for the path modules and ``unit-agg`` for the
weight forcing that SGM mode added to the aggregation units. ``tmk_sgm.sv`` has
no row, because its logic is being moved into modules of their own, and the
next draw should take its lines from those. Two draws with seed 73 gave m073
to m081, and the rows were committed before any of them ran.

.. code-block:: sh

   python3 tools/mutants_draw.py --units sgm --seed 73 --count 8 \
     --files rtl/tmk_sgm_left.sv,rtl/tmk_sgm_path.sv,rtl/tmk_sgm_prefetch.sv
   python3 tools/mutants_draw.py --units vagg,hagg --seed 73 --count 2 \
     --files rtl/tmk_vagg_issue.sv,rtl/tmk_hagg_slot.sv \
     --lines rtl/tmk_vagg_issue.sv:20,58-60,126 \
     --lines rtl/tmk_hagg_slot.sv:22,60-62,152,194

The first draw took four control and four data lines out of 89 and 74
candidates. ``--lines`` offers only the given lines of a file, here the lines
that the SGM weight forcing changed in ``tmk_vagg_issue`` and ``tmk_hagg_slot``
(``git diff a43d09b 379369f``). Only one of them has a fault in the operator
list, the weight register of ``tmk_vagg_issue``, so the second draw gave one
row instead of two. The line counts as control because it reads
``sgm_enable_i``, but its only fault changes the weight of a phantom column
from 0 to all ones. No operator of that draw applied to the SGM selection
itself (``sgm_enable_i ? SgmCentreWeight : weight_i``) or to the line of
``tmk_hagg_slot`` that forces the centre weight, so m082 to m084 below were
drawn for them once the script had an operator that does. The draw adds
``sgm`` to the units of ``tools/mutants_draw.py``, so a draw over every unit
picks other lines for a given seed than before. The rows in the table do not change.

The rows were run with ``MUTANT_ROWS="m073 m074 m075 m076 m077 m078 m079 m080
m081" MUTANT_JOBS=2 make mutants``, which took 165 s. The time is the wall time
of each row, two rows side by side on a shared machine.

.. list-table::
   :header-rows: 1

   * - Row
     - Line and fault
     - Test
     - Result
     - Time
   * - m073
     - ``tmk_sgm_path.sv:140``, last group of a pixel ``==`` turned into ``!=``
     - ``unit-sgm``
     - killed (raster-order assertion of ``tmk_sgm_path``)
     - 35 s
   * - m074
     - ``tmk_sgm_path.sv:290``, the upper-neighbour test ``l < Lanes - 1`` inverted
     - ``unit-sgm``
     - killed (MISMATCH of ``tb_sgm`` at pixel (0, 1))
     - 31 s
   * - m075
     - ``tmk_sgm_left.sv:133``, stage valid bits reset to all ones
     - ``unit-sgm``
     - killed (path-valid assertion of ``tmk_sgm``)
     - 31 s
   * - m076
     - ``tmk_sgm_path.sv:377``, running group minimum ``||`` turned into ``&&``
     - ``unit-sgm``
     - killed (MISMATCH of ``tb_sgm`` at pixel (1, 1))
     - 44 s
   * - m077
     - ``tmk_sgm_path.sv:347``, the cost subtracted from L_r instead of added
     - ``unit-sgm``
     - killed (bound assertion on S in ``tmk_sgm``)
     - 38 s
   * - m078
     - ``tmk_sgm_left.sv:120``, hold counter counting up
     - ``unit-sgm``
     - killed (hold assertion of ``tmk_sgm_left``)
     - 30 s
   * - m079
     - ``tmk_sgm_prefetch.sv:119``, write credit reset to all ones
     - ``unit-sgm``
     - killed (read-order assertion of ``tmk_sgm_path``)
     - 29 s
   * - m080
     - ``tmk_sgm_path.sv:175``, row counter counting down
     - ``unit-sgm``
     - killed (raster-order assertion of ``tmk_sgm_path``)
     - 27 s
   * - m081
     - ``tmk_vagg_issue.sv:123``, phantom weight ``'0`` turned into ``'1``
     - ``unit-agg``
     - killed (MISMATCH of ``tb_agg`` on Sv at output (129, 1))
     - 39 s
   * - m082
     - ``tmk_vagg_issue.sv:123``, phantom select inverted
     - ``unit-agg``
     - killed (MISMATCH of ``tb_agg`` on Sv at output (0, 0))
     - 43 s
   * - m083
     - ``tmk_hagg_slot.sv:149``, SGM centre weight select inverted
     - ``unit-agg``
     - killed (weight assertion of ``tmk_hagg_slot``)
     - 34 s
   * - m084
     - ``tmk_vagg_issue.sv:123``, SGM centre weight select inverted
     - ``unit-agg``
     - killed (MISMATCH of ``tb_agg`` on Sv at output (0, 0))
     - 36 s

Six of m073 to m081 are stopped by an assertion in the design before the
testbench compares anything. We ran the same builds by hand with
``+verilator+noassert`` on seed 5. For m073, m077, m078 and m079, ``tb_sgm`` then reports a MISMATCH in
the first frame that has one. m075 and m080 pass there, and on seed 1213, so
only the assertions kill them. Under m075 the left path marks a few stages
valid after reset. That valid is read only by an assertion of ``tmk_sgm``, and
we expect the state it writes to be replaced before a pixel reads it, because
the first pixel of a row starts from C. Under m080 the row count never equals
the last row, so the last row also writes its path vectors, which no later row
reads. Neither was proved equivalent at the outputs.

The invert-select operator of ``tools/mutants_draw.py`` negates the condition
of one ``?:`` operator, which is the same fault as swapping its arms, and
leaves out a condition that starts a line, because it may have begun on the
line before. ``--retake`` offers lines that rows already name, with only the
faults that none of their rows has. Two draws with seed 82 over the lines that
SGM mode changed in ``tmk_vagg_issue`` and ``tmk_hagg_slot`` gave m082 to
m084, committed before any of them ran:

.. code-block:: sh

   python3 tools/mutants_draw.py --units vagg,hagg --seed 82 --kind control \
     --count 2 --retake --files rtl/tmk_vagg_issue.sv,rtl/tmk_hagg_slot.sv \
     --lines rtl/tmk_vagg_issue.sv:20,123 \
     --lines rtl/tmk_hagg_slot.sv:22,149,191-193
   python3 tools/mutants_draw.py --units vagg --seed 82 --kind control \
     --count 1 --retake --files rtl/tmk_vagg_issue.sv \
     --lines rtl/tmk_vagg_issue.sv:123

The first draw gave the phantom select of line 123 (m082), so the second
offered that line alone, whose only fault left is the SGM select (m084). Line
192 of ``tmk_hagg_slot``, the copy of the select that only the weight
assertion reads, gets no row. The rows were run with ``MUTANT_ROWS="m082 m083
m084" MUTANT_JOBS=1 make mutants`` (115 s), and ``unit-agg`` passes on the
unchanged tree. Each fault shows in the first frame, which is in ASW mode. m083
is stopped by the assertion of ``tmk_hagg_slot`` that compares the stored
weights with the select of line 192. Run by hand with ``+verilator+noassert``
on seed 1, ``tb_agg`` reports a MISMATCH of H at output (0, 0) (Wt 20 against
5852). Lines with a conditional operator are now candidates, so a draw with an
earlier seed picks other lines than it did. The rows in the table do not
change.

Package constants and moved lines
---------------------------------

Three options of ``tools/mutants_draw.py`` serve draws over a change such as
the search offset.

.. list-table::
   :header-rows: 1

   * - Option
     - What it does
   * - ``--constant NAME=UNIT``
     - Offers the whole definition of the named ``tmk_pkg`` constant, its
       ``localparam`` line included, under that unit, whose test then runs the
       row. Without the option a draw offers the same package lines as before
   * - ``--diff A..B``
     - Offers only the RTL lines that the range adds or modifies (one
       revision alone compares it with the working tree). The RTL of the
       working tree must be that of ``B``, and ``--files`` and ``--lines``
       narrow the offer further
   * - ``--follow A..B``
     - Moves the line number of every row whose line the range moved, names
       the rows whose line it changed or removed, leaves a row in place that
       already reads its old text, rewrites the table and draws nothing

A draw also stops, naming the rows, when a row in the files it offers no longer
reads its old text at its line, because such a row would hide its new line
from the draw and offer its old one. ``tools/mutants_run.sh`` now takes make
variables in a row's test, for example ``test-top HARNESS_ONLY=sgm_16x16_d16``
for one top-level row, and reads the harness logs of that row.

The search offset fields moved the package functions down by seven lines, and
m043 and m069 to m072 follow them. The right-column delay moved the lines of
m015, m063, m081, m082 and m084 in ``tmk_vagg_issue`` and of m064 in
``tmk_vagg_lane``, and those rows follow them too. The tables above give each
row's line as it was drawn. Neither move changed a row's text, and the results
above are those of the runs before the move.

m085 was drawn with ``--constant SgmCentreWeight=vagg`` over ``tmk_pkg``, the
weight codes that both aggregation units use in SGM mode, and the row was
committed before it ran. The seed and count of the draw are not recorded in
the tree. The runner ran the row alone against ``unit-agg`` (twice, in 45 s
and 44 s), and once more with ``test-top HARNESS_ONLY=sgm_16x16_d16`` as its
test (88 s). The times are the wall time of the row alone on a shared
machine.

.. list-table::
   :header-rows: 1

   * - Row
     - Line and fault
     - Test
     - Result
   * - m085
     - ``tmk_pkg.sv:587``, old text ``localparam wcode_t [WindowSize-1:0]
       SgmCentreWeight = (WindowSize * WeightCodeWidth)'(1)``, new text the
       same with ``'(0)``, so every weight of SGM mode is 0
     - ``unit-agg``
     - killed (MISMATCH of ``tb_agg`` on Sv at output (0, 0) of the first SGM
       frame, ``sgm_full_rate``), and killed by the top-level row
       ``sgm_16x16_d16``

Every ASW frame of ``unit-agg`` before ``sgm_full_rate`` passed on the mutant.
No ASW frame can see the fault, because both units read the constant only
under ``sgm_enable``. The table keeps ``unit-agg`` as the row's test.

Search offset rows
------------------

The rows were moved across the change with ``--follow 7dbf4fe..HEAD``, which
moved m014, m058 to m062, m067 and m068 to new line numbers without touching
their statements. m015, m063, m064, m081, m082 and m084 had been moved
already. m086 to m097 were drawn with seed 86 from the lines that the change
adds or modifies, one draw per changed unit (``--diff 7dbf4fe..2673b46 --units
U``), two rows for ``tmk_regs``, two for ``tmk_cwgt``, three each for
``tmk_vagg`` and ``tmk_sel`` and two for ``tmk_post``, half in control logic.
The split by unit was chosen so that every changed unit has a row, so it is
not one blind draw. The table was committed before any of them ran.

The new and moved rows ran with ``MUTANT_JOBS=1`` in 1,843 s. Every moved row
and ten new rows are killed, m089, m090, m094 and m097 by assertions of the
design. m092 starts the step count of ``tmk_vagg_delay`` at all ones after a
flush, which rotates the delay ring by one entry. It is waived as equivalent,
because every step still reads the entry written ``o`` steps before it (the
unbounded ``formal/vagg`` proof passes on the mutated file) and the entries
that differ are read only in the first ``o`` steps of a frame, whose columns
never enter a lane window. A miter of two delays with free RAM contents would
prove it. m095 narrows a cast of the offset in ``tmk_sel_ring`` to 10 bits and
does not build (a Verilator width warning), so it is removed. Its value equals
the original's, because the 8-bit offset fits in 10 bits.


Refactoring and layout carry
============================

Two groups of targets check that a change of structure left the logic as it
was, and neither is part of CI, because both need the repository's history.
``make formal-refactor`` proves with eqy that ``tmk_vagg``, ``tmk_hagg``,
``tmk_sel``, ``tmk_top``, the left and right ``tmk_tcache`` and ``tmk_regs``
are equivalent to their versions at 6d48f11, before their logic moved into
modules of their own, and ``tmk_sgm`` to its version at 379369f
(``formal/refactor``, one ``.eqy`` file per unit, and
``make formal-refactor-<unit>`` for one). ``make layout-carry`` runs the flow's
synthesis of each layout row that ran on an earlier tree, at that tree and at
this one, and compares the netlists, or proves them equivalent in Yosys where
they differ (``syn/pnr/carry.mk``, integration guide, section "Layout runs").

The splits other than that of ``tmk_sgm`` belong to release 1.0 (7ac69c5), and
SGM mode changed these units after it. It added logic to ``tmk_vagg``,
``tmk_hagg``, ``tmk_regs`` and ``tmk_top``, and its three fields of
``tmk_frame_cfg_t`` give ``tmk_sel`` and ``tmk_tcache`` a wider ``cfg_i`` than
their gold versions, which eqy refuses to pair. So the new side of these six
proofs is read from git at 7ac69c5 as well, and the last line of each target
names both commits. ``tmk_sgm`` is proved on the working tree.

``make formal-asw`` then takes ``tmk_vagg``, ``tmk_hagg``, ``tmk_sel`` and both
caches from 1.0 to the working tree. Each is proved equivalent to its version
at 7ac69c5 on every output in every cycle from reset, with ``sgm_enable``,
``sgm_p1`` and ``sgm_p2`` held at 0 and the same black boxes as in its
refactor proof, except ``tmk_tcache_miss``, which takes the whole struct and is
read whole. A wrapper in ``formal/refactor`` takes the frame configuration of
1.0 at the port and appends the SGM fields at 0, and it stops elaboration if
they are no longer the last fields of the struct. With ``sgm_enable`` at 1 in a
scratch copy of the wrappers, both aggregation proofs fail (31 partitions of the
weight register of ``tmk_vagg_issue`` and the one partition of ``tmk_hagg``), as
they should, because SGM mode replaces the weights. ``tmk_top`` and
``tmk_regs`` differ from 1.0 on purpose (the ``tmk_sgm`` stage, the block
version and ``SGM_CTRL``), so they have no such target. Every target of both
groups passed in 20 s to 6 minutes on a shared machine.

Netlist runs
============

``make netlist-x`` and ``make netlist-test`` run the linked netlist of ``make
synth``, and neither is part of CI. The first resets it from an unknown state
in Icarus with the ASAP7 cell models and checks that every control output is
known. The second runs top-level tests of the harness on the whole netlist
against the reference model, ``path_16x16_d16`` and ``sgm_16x16_d16`` unless
``GLS_TESTS`` names others. Verilator builds each distinct part module of the
netlist once as a library, and then the glue of ``tmk_top`` and the harness
against those libraries, so that no RTL of the design but its package is in the
build. The cover module of the harness is left out and a stand-in bound in its
place, because its SGM cover points read signals inside ``u_sgm`` that the
netlist does not keep. No cover is collected on the netlist.

``make netlist-test`` runs top-level tests on the whole synthesized netlist in
Verilator, which gives no X propagation and no timing, with cell models written
from the Liberty functions. Each part module runs as a Verilator library behind
the wrapper that Verilator generates for it, which evaluates the part through
DPI calls on every change of its inputs and on every edge of its clock and
reset. The two default tests run one 16 by 16 frame at 16 levels each, the
first in ASW mode and the second in SGM mode at P1 = 2 and P2 = 8. In the SGM
frame the three upper paths read their path memories in every row after the
first, both penalties enter the path costs, and the confidence plane is
compared with the disparity and validity. Only 16 columns and 16 levels of
each path memory are reached. Both tests leave the left-right check, the
median, refinement and the mesh off, so a second run names
``full_radial_random_census`` in ``GLS_TESTS``. A mismatch on the whole netlist
is not traced to one part.

``make netlist-x`` leaves the aggregation lanes (about 1 million cells) unknown
instead of simulating them, because Icarus needs about 6.5 kB a cell. Its pass
holds for the whole netlist only as far as an unknown input never makes a gate
or flop output of the cell models known, which was read from their tables and
not proved. It tries one idle input pattern and 200 cycles after reset. The
macro models are generated copies that write a whole word (the platform models
OR it into the old word) and drop a specify block that Icarus rejects. A shape
that the platform has no Verilog model of is made from the 256x32 model, which
in the shipping netlist is ``fakeram7_128x64`` alone. The reset check starts no
frame, so it is the same in both modes.

Not covered
===========

The block issues nothing before START, so an AXI handshake in the first cycle
after reset can only be offered by the memory (every READY is high then). A
START written in the exact cycle a frame ends, an ABORT in the cycle a pending
start would launch, and an acknowledge in the cycle a record is written are not
aimed at, because the harness cannot see the cycle a frame ends before
``irq_o``. ``unit-regs`` drives these cases with the units replaced by stubs.
The number of line fetches of a tile cache beyond the lines that hold a tap
depends on the cache's geometry and replacement, which the specification leaves
open. ``REC_MISS_LEFT`` and ``REC_MISS_RIGHT`` are therefore compared with the
line reads seen at the port and held to that floor, but not predicted. The same
holds for the split of node rows and output rows into bursts beyond the 4 KB
rule.

In the back-to-back tests of the list the next frame's first request comes
after the interrupt of the frame before (each of them prints the margin, and in
``make test`` it was 5 cycles in every one). Only
``counters_b2b_page_vary``, which closes each frame's count 200 cycles after
the interrupt, makes the memory model move the port to the next frame before
the close.

The phantom sweeps place their window by an argument from port events (see
`Aborts and resets at the frame end`_), which assumes one write latency for
every burst and at least two cycles a column step, and holds for a 16 by 16
frame only. They put at least one point, not every cycle, inside the phantom
steps. The checks that no read is outstanding when a frame ends normally pass
with a wide margin in every test, also at the tighter bound of `Reads at the
limit and at the frame end`_, because the last R beat comes thousands of cycles
before the last write burst. The request-stop check (section "Errors and abort"
of the specification) sees a request near its limit only in
``held_error_reads``, ``held_error_writes`` and ``skid_abort_after_start``,
where each reaches its limit exactly, and in most error tests no request
follows the error at all. ``read_limit_error_read``, ``read_limit_error_write``
and ``read_limit_abort`` bring an R error, a B error and an ABORT to the limit
of 16 read IDs, but in them no new request follows the event at all, so none
of them brings a request up to the stop limit while all IDs are in flight. Their
error bursts and ABORT points were chosen from runs of this RTL. With the
latency that ``tmk_sgm`` added, the ABORT point of the 30th AR handshake met
only 15 IDs in flight in one round, and it was moved to the 28th, and the B
error needs the harness's ``fan`` mesh, because on the vertical meshes no write
burst is open while all 16 IDs are in flight.

The two timing bounds of the left-path loop are a matter of synthesis timing
(``make synth UNIT=tmk_sgm``, not yet run), and simulation checks only that no
group waits at 128 levels. The path-memory proofs cover frames of 2 columns at 32 levels, and
path 2 at 48 levels in a run outside ``make formal``. Wider frames and more
words a column are checked only in simulation (see `Formal proofs`_).
