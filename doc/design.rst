=====================
Temuka-SDE design
=====================

Temuka-SDE is twelve units joined by valid/ready streams, and from the mesh on
every stream runs in raster order of output pixels. ``tmk_top`` instantiates
and wires the units and the skid buffers between some of them. The
behaviour at the ports is in the interface specification, and the structs
named here are in ``tmk_pkg``.

Units and streams
=================

.. code-block:: text

   APB --> tmk_regs --(shadow cfg, frame_start, frame_abort)--> every unit

   AXI AR/R <--> tmk_rd <--> tmk_mesh (node rows)
                        <--> tmk_tcache left  (lines)
                        <--> tmk_tcache right (lines)

   tmk_mesh --samples--> tmk_tcache left  --quads--+
            --samples--> tmk_tcache right --quads--+--> tmk_remap
                                                        | rectified pixels
                                                        v
                  tmk_lbuf (census ring) <--> tmk_cwgt (census)
                  tmk_lbuf (aggregation ring) <--> tmk_cwgt (weights)
                                                        | column packets
                                                        v
                       tmk_vagg --vertical groups--> tmk_hagg
                       --horizontal groups--> tmk_sgm --horizontal groups-->
                       tmk_sel --left and right results--> tmk_post
                       --> AXI AW/W/B

A producer holds valid and its payload until ready, and a consumer may hold
ready low at any time.

.. list-table::
   :header-rows: 1

   * - Stream
     - Struct
     - From
     - To
     - Unit of transfer
   * - read requests
     - ``tmk_rd_req_t``
     - mesh, caches
     - ``tmk_rd``
     - one burst
   * - read beats
     - ``tmk_rd_beat_t``
     - ``tmk_rd``
     - mesh, caches
     - one R beat, no ready
   * - samples
     - ``tmk_sample_t``
     - ``tmk_mesh``
     - ``tmk_tcache``
     - one 2x2 footprint
   * - quads
     - ``tmk_quad_t``
     - ``tmk_tcache``
     - ``tmk_remap``
     - four texels
   * - rectified pixels
     - ``tmk_rect_px_t``
     - ``tmk_remap``
     - ``tmk_lbuf``
     - one pixel of both cameras
   * - census columns
     - ``tmk_census_col_t``
     - ``tmk_lbuf``
     - ``tmk_cwgt``
     - 7 rows of one column
   * - aggregation words
     - ``tmk_agg_word_t``
     - ``tmk_cwgt``
     - ``tmk_lbuf``
     - one pixel with its census codes
   * - aggregation columns
     - ``tmk_agg_col_t``
     - ``tmk_lbuf``
     - ``tmk_cwgt``
     - 31 rows of one column
   * - column packets
     - ``tmk_col_pkt_t``
     - ``tmk_cwgt``
     - ``tmk_vagg``
     - one column step
   * - vertical groups
     - ``tmk_vgroup_t``
     - ``tmk_vagg``
     - ``tmk_hagg``
     - 16 disparities of one column step
   * - horizontal groups
     - ``tmk_hgroup_t``
     - ``tmk_hagg``, ``tmk_sgm``
     - ``tmk_sgm``, ``tmk_sel``
     - 16 disparities of one output pixel
   * - left results
     - ``tmk_left_res_t``
     - ``tmk_sel``
     - ``tmk_post``
     - one output pixel
   * - right results
     - ``tmk_right_res_t``
     - ``tmk_sel``
     - ``tmk_post``
     - one final right disparity

Modules
=======

Each unit is a module of its own, and the larger units are split into the
modules below. ``tmk_fifo``, ``tmk_credit_fifo`` and the RAM wrapper
``tmk_ram_sp`` are shared by several units. The ``tmk_skid`` buffers of
``tmk_top`` sit in ``tmk_top_read_skid`` and ``tmk_top_packet_skid`` (see
`Skid buffers`_).

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules inside it
   * - ``tmk_regs``, ``tmk_rd``
     - none
   * - ``tmk_mesh``
     - one ``tmk_mesh_camera`` per camera, each with the node-row fetcher
       ``tmk_mesh_fetch``, the vertical interpolation ``tmk_mesh_column`` and
       the horizontal interpolation and sampling ``tmk_mesh_pixel``
   * - ``tmk_tcache``
     - the tag stage ``tmk_tcache_tag``, the miss queues ``tmk_tcache_miss``,
       the data stage ``tmk_tcache_data``, and ``tmk_tcache_fifo``, which
       holds the frame flush and two ``tmk_fifo`` (the two-entry input skid
       that drives ``sample_ready`` and the in-order sample FIFO between the
       stages)
   * - ``tmk_remap``
     - ``tmk_remap_interp``
   * - ``tmk_lbuf``
     - two ``tmk_lbuf_ring``, one for the census ring and one for the
       aggregation ring
   * - ``tmk_cwgt``
     - the census transform ``tmk_cwgt_census``, the vertical weight codes
       ``tmk_cwgt_vweight`` and the horizontal weight codes
       ``tmk_cwgt_hweight``
   * - ``tmk_vagg``
     - the packet stage ``tmk_vagg_issue``, the right-column delay
       ``tmk_vagg_delay``, sixteen ``tmk_vagg_lane``, and the output stage
       ``tmk_vagg_out`` with a ``tmk_credit_fifo``
   * - ``tmk_hagg``
     - the input register ``tmk_hagg_slot``, seventeen ``tmk_hagg_lane``
       (sixteen lanes and the total-weight lane), and the output stage
       ``tmk_hagg_out`` with a ``tmk_credit_fifo``
   * - ``tmk_sgm``
     - the input stage ``tmk_sgm_in`` (input register, cost extraction and
       the take), the left path ``tmk_sgm_left``, three ``tmk_sgm_path`` for
       the upper paths, each with its own path memories and a
       ``tmk_sgm_prefetch``, and the output stage ``tmk_sgm_out`` with the ASW
       skid buffer, the sum and a ``tmk_credit_fifo`` (see
       `Semi-global mode`_)
   * - ``tmk_sel``
     - the input register and candidate masks ``tmk_sel_head``,
       ``tmk_sel_tree`` for the four lowest costs of each group, the merge
       loop stage ``tmk_sel_best`` (with ``tmk_sel_merge``) over the groups
       of a pixel, ``tmk_sel_finish``, the right view in ``tmk_sel_norm`` and
       ``tmk_sel_ring``, and ``tmk_sel_output``, which holds the left result
       FIFO (a ``tmk_fifo``) with its credit count and keeps both outputs
       quiet during an abort
   * - ``tmk_post``
     - the left-right check ``tmk_post_lr`` with its delay
       ``tmk_post_delay``, the median ``tmk_post_median``, one
       ``tmk_post_plane`` per output plane, and the write manager
       ``tmk_post_write``

The stage types of the tile cache (``tmk_tcache_entry_t`` and
``tmk_tcache_miss_t``) and the types between the parts of ``tmk_cwgt``
(``tmk_centre_pixel_t`` and ``tmk_vstep_t``) are in ``tmk_pkg`` with the
unit-boundary structs, so each part can be synthesized and laid out as its own
top. Outside their assertions, ``tmk_sel``, ``tmk_tcache`` and ``tmk_top`` hold
only instances and the wires between them, so every gate of each lies in a
module that can be laid out as its own top. ``tmk_tcache_fifo`` defaults to the
depths of the left cache, and the right cache gives it the shorter in-order
FIFO (``RightFifoDepth``).

Frame control
=============

``tmk_regs`` drives the shadow configuration ``cfg``, the one-cycle
``frame_start`` pulse and the ``frame_abort`` level, each from its own flops.
The shadow takes its new value at the clock edge that raises ``frame_start``
and holds until the next one, so ``cfg`` is stable for a whole frame. A
configuration that fails a check never produces ``frame_start``.

``frame_abort`` rises after an error event or a software abort and falls when
the frame ends. While it is high every unit except ``tmk_rd`` and ``tmk_post``
clears its per-frame state and holds its valid outputs low. ``tmk_rd`` raises no
new ``ar_valid``, keeps a raised one until ``ar_ready``, and accepts and routes
every outstanding beat. The write manager of ``tmk_post`` (``tmk_post_write``)
raises no new ``aw_valid``, completes any burst whose AW is up or issued, and
collects every B. Clients of ``tmk_rd`` accept beats at any time, also while
aborting.

``tmk_post_write`` pulses ``frame_done`` when the last B of both planes has
returned. ``tmk_regs`` ends a normal frame once it has seen ``frame_done`` with
``rd_idle`` high, and an aborting frame once ``rd_idle`` and ``wr_idle`` are
both high. ``tmk_rd`` and ``tmk_post`` report AXI errors as one-cycle events in
``tmk_err_t``, and the units report counter increments in ``tmk_count_t``.

Skid buffers
============

Several units pass a handshake from an input to an output in the same cycle.
The ready of ``tmk_vagg`` follows its flush, ``tmk_cwgt`` passes the ready of
its column packets on to the aggregation columns of ``tmk_lbuf`` (where it ends
at the column register), a read client lowers its request valid on its flush,
and ``tmk_rd`` grants a request from the valids of all clients. Two such units
in a row make one combinational path through both, which the timing run of a
single unit never sees. ``tmk_top`` therefore places a ``tmk_skid`` on the
column packets from ``tmk_cwgt`` to ``tmk_vagg`` (in ``tmk_top_packet_skid``)
and on the request stream of each read client (the three in
``tmk_top_read_skid``). The packet skid is a module of its own, because its
1,723-bit packet in and out gives it 3,454 pins. ``tmk_top_read_skid`` also
forms the line-count strobes of the frame record from the requests that
``tmk_rd`` takes.

A skid buffer drives valid, payload and ready from flops, takes a word in every
cycle and adds one cycle of latency. It is emptied by the same signal as the
units it joins: ``frame_start`` or ``frame_abort`` for the column packets, and
``frame_abort`` alone for the read requests, because ``tmk_rd`` does not clear
on a frame start. In the first cycle of ``frame_abort`` its valid may still be
high, which the consumer ignores as it does every input while it flushes.

The read path must be empty when ``frame_start`` rises. We expect it to be,
because a client requests only data that its frame consumes before the last
pixel and an abort flushes the rest, but that is an argument and not a proof.
Assertions at the end of ``tmk_top`` check in every top-level test that no
client or read skid holds a valid request from the last write response or the
abort of a frame up to the next ``frame_start``, and that ``tmk_rd`` is idle at
that start.

Read manager clients
====================

A client sends ``tmk_rd_req_t`` with a 32-bit 16-byte-aligned address, ``len``
(beats minus one, at most 15) and a tag of its own choosing. ``tmk_rd``
allocates an AXI ID, issues the burst and returns each beat to that client with
its tag, the beat index within the burst, ``last`` and ``err`` (the beat's
response was not OKAY). Beats of one burst arrive in order, and beats of
different bursts may interleave. ``rd_beat_valid`` has no ready, so a client
must accept one beat in every cycle.

The clients are the mesh fetcher (client 0, fixed priority) and the left and
right tile caches (clients 1 and 2, round robin).

Pixel order
===========

Every stream from ``tmk_mesh`` to ``tmk_post`` is in raster order of output
pixels, and no stream carries a gap between rows.

Samples
-------

For each output pixel ``tmk_mesh`` sends the left luma sample and then the left
chroma sample to the left cache, and the right luma sample to the right cache.
A sample carries the clamped tap columns and rows, the 6-bit fractions and the
outside flag of its camera. Chroma samples carry ``chroma`` set, and their
columns count chroma samples (two bytes each). The caches return quads in the
order of their samples, and ``tmk_remap`` joins one left luma quad, one left
chroma quad and one right luma quad into a rectified pixel.

Line-buffer columns
-------------------

``tmk_lbuf`` holds two ``tmk_lbuf_ring``. The census ring takes rectified
pixels and gives ``tmk_cwgt`` one 7-row column per step, with three pad steps
after each row end. The aggregation ring takes the aggregation words back and
gives one 31-row column per step, followed by the 15 phantom steps of the frame
end. A ring reads all its banks in one cycle and holds the step in its own
step register while the banks keep their read words. The census ring reads at
most once every 2 cycles at any number of levels, and the aggregation ring at
most once per pixel period ``P``.

Each column then passes its bank selection (the rows clamped into the frame
for the census ring, the 32-bank rotation and the frame mask for the
aggregation ring) and enters a column register in ``tmk_lbuf``, which drives
the port. A column register is loaded only when it is empty, and its ready to
the ring is its empty flag. Neither the load enable nor the ring's ready
therefore depends on the ready of ``tmk_cwgt``, and the rotation ends at a flop
of the unit rather than at a port. That path, from the ring's step row
through the rotation to ``agg_col_o``, failed setup in the earlier layouts of
``tmk_lbuf``.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Loaded
     - Emptied
   * - census column (``tmk_census_col_t``)
     - 240 and valid
     - when the census ring offers a step and the register is empty
     - by the ready of ``tmk_cwgt``, ``frame_start`` or ``frame_abort``
   * - aggregation column (``tmk_agg_col_t``)
     - 2,349 and valid
     - when the aggregation ring offers a step and the register is empty
     - by the ready of ``tmk_cwgt``, ``frame_start`` or ``frame_abort``

A column reaches ``tmk_cwgt`` one cycle after it leaves its ring, and a
register passes at most one step every two cycles. A step with a read loses
nothing by this, because the ring reads the next column while the register
still holds the last one. Steps without a read go from one cycle each to two:
the three pad steps of each census row and the 15 phantom steps. When nothing
stalls it, a census row thus takes ``2W + 6`` cycles from the read of its
column 0 to that of the next row (2,566 cycles at ``W = 1280``).

The ring may read column ``c + 1`` while the register holds column ``c``. Its
next column is then ``c + 2``, and its writer may fill the oldest bank at the
columns below ``c + 2``. Both held columns have been read already, and a bank
keeps its read word until its next read, which waits for the ring's step
register to empty. ``frame_start`` and ``frame_abort`` empty the column
registers in the same cycle as the rings and ``tmk_cwgt``, also when a column
loads in that cycle. A frame start never finds a column held, because an
abort has emptied the registers, and a frame that ends normally has taken its
last census and aggregation steps before its last pixel is written.

Column steps
------------

``tmk_cwgt`` emits one column packet per column step. The steps are
``(y, xc)`` for every row ``y`` and column ``xc`` in raster order, followed by
15 phantom steps with ``phantom`` set, ``y = H-1`` and ``xc = W`` to ``W+14``.
A step carries, for the 31 rows ``y-15`` to ``y+15`` (index ``j`` is row
``y - 15 + j``), the left and right census codes of column ``xc`` and the
vertical weight codes. Rows outside the frame, and every row of a phantom step,
have weight code 0 and census codes 0.

Each step also carries the side information of one output pixel. Step ``k`` in
the sequence (counting phantoms) forms output pixel ``k - 15`` in raster order,
so the first 15 steps form no output (``out_valid`` low). For a valid output
``(out_x, out_y)`` the side carries the 31 horizontal weight codes for columns
``out_x - 15`` to ``out_x + 15`` (index ``i`` is column ``out_x - 15 + i``),
zero for columns outside the frame, the output pixel's ``inv_left``, and the
``inv_right`` of column ``out_x - o`` of its row, 0 when ``out_x < o`` (see
`Right flag delay`_). When ``out_valid`` is low these fields are zero. ``frame_last``
marks the last step.

Inside ``tmk_cwgt``, ``tmk_cwgt_vweight`` forms the vertical weight codes of
a step and passes the census codes of its column, read back from the
aggregation ring, on beside them. It owns the handshake of the aggregation
columns and of the column packets. ``tmk_cwgt_hweight`` keeps the centre pixels of the
last 31 steps in a window whose middle entry is the output pixel, and takes
the horizontal codes between that pixel and each entry of its own row. It
advances on the same handshake, so its stages stay in step with those of
``tmk_cwgt_vweight``. Each entry carries its row, so entries of another row,
phantom steps and the empty entries at the frame start weigh 0.

Groups
------

At ``G = NDISP / 16`` groups per step, ``tmk_vagg`` emits for each step the
groups ``g = 0`` to ``G-1`` in order, lane ``l`` holding window index
``k = 16g + l``, which is disparity ``o + k`` (see `Search offset`_), each with
the step's side information. ``tmk_hagg`` keeps the vertical sums of
the last 31 steps and for each step with ``out_valid`` emits ``G`` horizontal
groups of output ``(out_x, out_y)``. Window column ``i`` is the step
``30 - i`` steps back, which is column ``out_x - 15 + i`` of the same row
wherever its weight is nonzero.

Both passes are fixed-latency pipelines, four stages in ``tmk_vagg`` and five
in ``tmk_hagg``, that end in an output FIFO two entries deeper than the
pipeline (``tmk_credit_fifo``). A group is issued into the pipeline only while
a FIFO entry is free for it, so a stall on the output never has to stop the
lanes.

``tmk_vagg`` itself only wires its parts. ``tmk_vagg_issue`` holds the packet
register and issues the groups. The right codes of a packet go straight to the
lanes through the right-column delay, and ``tmk_vagg_issue`` raises the
window write of lane ``xr mod 16`` for the delayed column ``xr = xc - o`` (see
`Right-column delay`_).
Its stage registers carry each group's order fields and the column weight
``Sv`` beside the four lane stages. ``tmk_vagg_out`` rotates the sixteen lane
sums back to window order and keeps the output FIFO, whose free entries are
the credits that ``tmk_vagg_issue`` issues against. The lane depth is
``VaggStages`` in ``tmk_pkg``, so both parts can be laid out as tops at the
shipping configuration.

Each lane of ``tmk_hagg`` keeps the 30 past steps of every group in a
column-cyclic buffer. Counting steps from frame start, step ``s`` writes its
sums into slot ``s mod 30``, over the step 30 back, and nothing else in the
buffer moves. Slot ``k`` then holds window column ``(k - s) mod 30``, so the
weight codes move instead of the data. The 30 codes of a step are rotated into
slot order once, when its first group enters, and the 93 bits are shared by
the 16 lanes and the total-weight lane. The current step's sums are added
directly under code 30. For example at step 32 the sums go into slot 2, and
slot 3 holds the step 29 back, so slot 3 meets weight code 1. The total weight
``Wt`` comes from a lane of one group that takes the column weight ``Sv`` once
per step.

``tmk_hagg`` itself only wires its parts. ``tmk_hagg_slot`` holds the input
register, counts the steps and the window slot, and rotates the weight codes.
It lets a group of a step with ``out_valid`` leave only while the output FIFO
has a free entry. ``tmk_hagg_out`` carries each group's side information
through five stages beside the lanes, joins it with the lane sums and ``Wt``,
and holds the output FIFO with its credit count. Their default parameters are
those that ``tmk_hagg`` gives them, and neither has a type parameter, so each
can be the top of a one-unit synthesis or layout run.

Results
-------

``tmk_sel`` emits one left result per output pixel in raster order. The result
carries the 8.4 disparity before the left-right check and median, the whole
winner ``d1`` (offset included, 8 bits), the confidence and ``invalid`` (no
candidate, uniqueness or margin failed, or ``inv_left``). It emits ``W`` right
results a row in raster order of ``xr``, each with the right pixel's
``inv_right`` and its whole disparity ``dR(xr, y)``. Right pixel ``xr`` is final
once left pixel ``min(xr + o + D - 1, W - 1)`` of its row has been evaluated,
and right pixels ``W - o`` to ``W - 1`` come as invalid results at the row end.

``tmk_post`` delays each left result until right pixel ``x - o`` of its row is
final, or not at all when ``x < o``, applies the checks of the output rule,
runs the median and writes both planes.

Each output pixel enters the packers of both planes (``tmk_post_plane``) in
the same cycle. A packer cuts its plane into bursts of up to 16 beats that end
at a row end or a 4 KB boundary. ``tmk_post_write`` offers a burst to AW only
once all its beats are queued, alternates between the planes when both have a
burst ready, and sends the W beats in AW order from the cycle in which the
burst's ``aw_valid`` rises. A W beat therefore never comes before its
burst's ``aw_valid``, and the bursts of the two planes interleave in an order
that the interface leaves free.

Pixel period
============

A pixel is ``G`` groups, and the pixel period is ``P = max(G, 2)`` cycles, so
that every single-port line-buffer bank has a read slot and a write slot per
pixel. Only ``G = 8`` has a throughput target. At smaller ``G`` a unit may hold
off its input while its own buffers are busy. A stall anywhere in the engine
holds the whole engine, and the rings and FIFOs upstream absorb it.

At ``G = 8`` the aggregation ring reads a row in ``8W`` cycles and the census
ring needs ``2W + 6``, so the census ring is far ahead. The column registers
then cost only two cycles of latency from a rectified pixel to its column
packet, one in each ring's column, and a pixel still takes 8 cycles. At ``G``
of 1 and 2 the aggregation ring would read a row in ``2W`` cycles, so the
census ring sets the pace at ``2 + 6 / W`` cycles per pixel unless the front
end is slower, for example 2.005 at ``W = 1280`` and 2.375 at ``W = 16``.
``tmk_sel`` and ``tmk_post`` also hold the engine off now and then at these
level counts, so the engine runs slightly slower than one pixel per period
there.

Semi-global mode
================

In SGM mode (``cfg.sgm_enable``) the block matches with four path costs
instead of the weighted window. The mode, ``P1`` and ``P2`` are shadowed, so a
frame runs in one mode from its start to its end, and every unit before
``tmk_vagg`` and after ``tmk_sel`` works the same in both modes. The
interface specification, section "Semi-global mode", defines ``C``, ``L_r``,
``M_r`` and ``S``. This section explains how ``tmk_vagg`` and ``tmk_hagg``
form ``C``, how the new ``tmk_sgm`` forms the paths and ``S``, and what
``tmk_sel`` makes of ``S`` without any change of its own. ``tmk_regs`` holds
the mode and the penalties in ``SGM_CTRL``.

Cost through the aggregation units
----------------------------------

In SGM mode the cost of a pixel is its own census cost ``C(x, y, d)``, at
most 24, with no weight. ``tmk_vagg`` and ``tmk_hagg`` already form it. Each
vertical lane sums the window rows under their weight codes, and row index 15
is the centre row, so in SGM mode ``tmk_vagg_issue`` replaces the vertical
codes of every step by code 1 at index 15 and 0 elsewhere (a phantom step
still weighs 0). Code 1 weighs 1, so a lane emits
``V(x, y, d) = C(x, y, d)``. ``tmk_hagg_slot`` replaces the horizontal
codes the same way, code 1 at column index 15 and 0 elsewhere, and
``tmk_hagg`` emits
``H(x, y, d) = V(x, y, d) = C(x, y, d)`` for its output pixel. The cost ``N``
of a right column left of column 0 comes out of the lanes as in ASW mode.

Nothing else in the two units changes, so the stream out of ``tmk_hagg`` keeps
its order, its phantom steps at the frame end and the drop of the 15 outputs
of row -1. Only ``hsum`` changes meaning (at most 24, the bits above
``CostWidth`` zero), and ``total_weight`` carries 1, which ``tmk_sgm``
replaces.

The sum unit
------------

``tmk_sgm`` sits between ``tmk_hagg`` and ``tmk_sel`` and holds one module per
path and the sum:

.. code-block:: text

   tmk_hagg --horizontal groups--> tmk_sgm --horizontal groups--> tmk_sel

   tmk_sgm:  ASW: skid buffer ----------------------------------------+
             SGM: input register --take--> tmk_sgm_left  (path 0) --+ |
                        |           +----> tmk_sgm_path  (path 1) --+ |
                        |           +----> tmk_sgm_path  (path 2) --+ |
                        |           +----> tmk_sgm_path  (path 3) --+ |
                        |                                           v v
                        +--side fields, 8 stages--> sum --> output FIFO --> out

The input register and the take are in ``tmk_sgm_in``, and the skid buffer,
the side fields, the sum and the output FIFO in ``tmk_sgm_out``, so that
``tmk_sgm`` itself only instantiates and wires.

In ASW mode every group goes through a ``tmk_skid`` with all its fields
unchanged, one cycle later, and the path modules do nothing. Their memories
are not touched.

In SGM mode a group waits in the input register, which keeps the 16 costs and
the position, until the output FIFO holds a credit for it and every path
module raises ``ready_o``. All four paths then take it in the same cycle
(``take``). Each returns the 16 path costs ``L_r`` of that group exactly
``SgmPathLatency`` (8) cycles later, and ``tmk_sgm`` adds the four vectors
into the output FIFO as ``S``, zero-extended to ``hsum``, with
``total_weight`` set to ``SgmTotalWeight`` (512). The side fields travel
beside the paths in an 8-stage shift register. The FIFO is the
``tmk_credit_fifo`` of the aggregation units, two entries deeper than the
latency, and a group is taken only against a free entry. A stall at
``tmk_sel`` therefore stops the takes and never a path, so the recurrences
and the memory schedules below never have to stop in the middle of a pixel.
``frame_start`` and ``frame_abort`` empty the input register, the FIFO and
every path module.

Each path keeps the recurrence of the specification::

    A_r(p, d) = min(L_r(q, d), L_r(q, d-1) + P1, L_r(q, d+1) + P1)
    L_r(p, d) = C(p, d) + min(A_r(p, d) - M_r(q), P2)

with ``q`` the predecessor of ``p`` on path ``r``. Path 0 comes from the left
neighbour ``(x-1, y)``, path 1 from the upper left ``(x-1, y-1)``, path 2 from
above ``(x, y-1)`` and path 3 from the upper right ``(x+1, y-1)``. Where ``q``
lies outside the frame the path starts again from ``L_r = C``, which is column
0 for paths 0 and 1, column ``W-1`` for path 3 and row 0 for paths 1 to 3. No
storage is cleared between frames for that reason. ``A_r`` is never below
``M_r(q)``, so every ``L_r`` lies in 0 to 151 and fits ``sgm_path_t`` (8
bits), and ``S`` is at most 604. Both bounds carry assertions. Group ``g``
needs lanes ``-1`` and ``16`` of the predecessor's vector too, that is lane 15
of group ``g-1`` and lane 0 of group ``g+1``.

The left path
-------------

The predecessor of path 0 is the previous pixel of the stream. At 128 levels
its last group is taken in the cycle before the first group of the current
pixel, but ``L_0(p, d)`` needs ``M_0(p-1)``, the minimum over all groups of
``p-1``. We break this loop exactly. Because a minimum commutes with adding a
constant::

    L_0(p, d) = min(C(p, d) + A_0(p, d) - M_0(p-1), C(p, d) + P2)

and the minimum over ``d`` gives::

    M_0(p) = min(X(p) - M_0(p-1), Y(p) + P2)
    X(p)   = min over d of (C(p, d) + A_0(p, d))
    Y(p)   = min over d of C(p, d)

``X`` and ``Y`` need only ``C`` and ``A_0``, so ``tmk_sgm_left`` folds them
over the groups as they arrive, and the loop through ``M_0`` shrinks to one
subtraction, one addition and one comparison per pixel.

For example, with four levels, ``P1 = 2`` and ``P2 = 4``, let the previous
pixel have ``L_0 = (3, 20, 20, 20)``, so ``M_0(p-1) = 3``, and the current
pixel ``C = (9, 9, 9, 0)``. Then ``A_0 = (3, 5, 20, 20)``, and the direct
rule gives ``L_0 = (9 + 0, 9 + 2, 9 + 4, 0 + 4) = (9, 11, 13, 4)`` and
``M_0(p) = 4``. The split form has ``C + A_0 = (12, 14, 29, 20)``, so
``X = 12`` and ``Y = 0``, and ``min(12 - 3, 0 + 4) = 4``. The clamp at ``P2``
sets the minimum here, and ``Y`` carries it.

``tmk_sgm_left`` runs each group through fixed stages, counted in cycles after
its take.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - ``A_0`` from the held ``L_0`` of the previous pixel and ``P1``
   * - 1
     - ``C + A_0``, and the 16-input minimum trees of ``X`` and ``Y`` start
   * - 3
     - ``X`` and ``Y`` folded over the groups of the pixel
   * - 4
     - ``M_0`` of the pixel updated from its last group
   * - 5
     - ``M_0(p-1)`` of the previous pixel subtracted
   * - 6 (``T``)
     - ``L_0`` formed, registered for the next pixel and sent on

``T = SgmLeftDelay = 6`` is fixed by two bounds, which the specification
states. First, from the take of the last group of ``p-1`` the chain through
``A_0``, ``C + A_0``, the minimum trees, the fold, the ``M_0`` update and
``L_0`` of the first group of ``p`` must finish within ``T + 1`` cycles,
because that first group is taken one cycle later and forms ``L_0`` at its own
stage ``T``. Counting the take of the last group of ``p-1`` as cycle 0, the
chain therefore ends in cycle ``T + 1 = 7`` and has eight cycles, one more
than the stages of a single group. Its dozen or so 8-bit steps sit in stages 0
to 4 of the last group of ``p-1`` (cycles 0 to 4) and in stages 5 and 6 of the
first group of ``p`` (cycles 6 and 7). In cycle 5 the new ``M_0(p-1)`` only
moves into the register that stage 5 reads, so the chain has logic in seven of
its eight cycles.
Second, ``A_0(p, g)`` reads ``L_0(p-1, g+1)``. At ``G = 8`` group ``g`` of
``p`` is taken 7 cycles after group ``g+1`` of ``p-1``, whose ``L_0`` appears
at stage ``T`` and is registered, so ``T`` can be at most 6. A gap in the input
only widens both margins.

At fewer than 8 groups a pixel is shorter than this loop. ``tmk_sgm_left``
then lowers ``ready_o`` after the last group of a pixel for ``T + 2 - G``
cycles, so that group ``g`` of the next pixel is taken at least ``T + 1``
cycles after group ``g+1`` of this one, whose ``L_0`` it reads and which is
registered at stage ``T``. At ``G = 1`` there is no group ``g+1``, and the one
group needs only group 0 of the previous pixel, so the wait is ``T`` cycles,
one less than the rule gives. The left path then lets a pixel through every 8
cycles at 32 to 112 levels and every 7 at 16, as at 128. At
48, 80 and 112 levels (odd ``G``) the upper paths add one more cycle, because
the last two groups of a pixel each end a word and two such groups are never
taken in consecutive cycles (see `Path memories`_), so a pixel takes 9 cycles
there. The pixel-period rule allows this, and no throughput target applies
below 128 levels. The path restarts at column 0 of every row, where no wait is
needed.

Path memories
-------------

The three upper paths read the path vectors of the row above. For each of
them ``tmk_sgm_path`` keeps one row of vectors and one row of minima
``M_r`` in ``tmk_ram_sp`` macros, so every access to the row above goes
through one single-port RAM of each kind per path.

.. list-table::
   :header-rows: 1

   * - Memory
     - Word
     - Depth at 1280 columns and 128 levels
     - Address
   * - Path vectors
     - two groups of one column, 2 x 16 x 8 = 256 bits
     - ``MaxWidth * MaxDisp / 32`` = 5,120
     - ``x * MaxDisp / 32 + g / 2``
   * - Minima
     - ``M_r`` of one column, 8 bits
     - ``MaxWidth`` = 1,280
     - ``x``

A path reads one group and writes one group per cycle at 128 levels, which a
single port can serve only with words of two groups. Every macro has a fixed
read slot and a fixed write slot in alternate cycles, set by a free-running
parity. Reads are not tied to the groups as they arrive. ``tmk_sgm_prefetch`` keeps
its own read position, from ``frame_start`` and the frame's width, height and
level count, and fills a prefetch queue of three words that runs ahead of the
input in raster order. A word is written once its last group has formed its
``L_r``, and the minimum goes into its own RAM with the last word of the
pixel. Writes wait in a one-entry write queue for their slot, and a group that
ends a word is never taken in the cycle after another one, so the write slots
keep up. A gap in the
input therefore never puts two accesses on one macro in one cycle. Had the
reads been tied to the arrivals, pixel ``p`` would read in cycles 0, 2, 4 and
6 and write in 3, 5, 7 and 9, and if ``p+1`` came one cycle late it would read
its word 1 in cycle 9, on top of the last write of ``p``. ``ready_o`` is high
only when the prefetch queue holds every word and the minimum that the next
group in raster order needs, lane 0 of the next group included, and the word
that the group may end finds its write slot free, so a group once taken never
waits for the memory.

The reads run ahead, so they must never see a word that the current row has
already replaced. The three paths read different columns:

.. list-table::
   :header-rows: 1

   * - Path
     - Pixel ``x`` reads column
     - Pixel ``x`` writes column
     - Why the read comes first
   * - 1
     - ``x - 1``
     - ``x``
     - The vector of column ``x`` waits in a one-vector buffer until pixel
       ``x + 1`` has read column ``x`` of the row above
   * - 2
     - ``x``
     - ``x``
     - The pixel reads its column before it can form the vector it writes
   * - 3
     - ``x + 1``
     - ``x``
     - Pixel ``x - 1`` read column ``x`` before pixel ``x`` was taken

Path 1 is the only one that writes a column that a later pixel of the same row
still has to read, which is why it holds one vector back. Without the buffer,
pixel 5 would overwrite column 5 of row ``y-1`` with its own vector for row
``y``, and pixel 6 would then read row ``y`` in place of the row above. Pixel
``x + 1`` writes the held vector of column ``x`` word by word as it forms its
own words, each after it has taken the word of column ``x`` that it read. The
vector of column ``W-1``, which no pixel of path 1 reads, is dropped, and so is
column 0 of path 3. The last row writes nothing, and row 0 reads nothing,
because every path starts there from ``C``. Column 0 of path 1 and column
``W-1`` of path 3 read nothing either.

In the other direction, a word of row ``y-1`` is normally written about a row
before row ``y`` reads it, far more than the prefetch runs ahead. On a narrow
frame the prefetch can catch up with the writes of the row above, so it also
counts the words written and the words read. Every path reads the words of the
row above in the order they were written, and a read of word ``k`` of a column
waits until every word of that column from ``k`` on has been written, which
also covers the minimum written with the last word.

Each path module asserts that no read returns a word whose write of the row
above is still queued and that no write replaces a word before its read, and a
small proof checks the same order at a reduced size (see the test plan,
section "Formal proofs").

Selection in SGM mode
---------------------

``tmk_sel`` gets ``S`` in ``hsum`` and 512 in ``total_weight`` and needs no
change. With ``Wt = 512`` the right view has ``e = 9`` and
``r = 2^18 / 512 = 512``, so ``Hn = (S * 512) >> 9 = S`` and the right view
compares ``S`` itself, as the specification requires. The margin test
``512 (C2 - C1) < f Wt`` becomes ``C2 - C1 < f``, a floor in units of ``S``.
The winner, the second cost, refinement and confidence work on ``S`` as on
``H``. ``S`` is at most 604, far inside the widths of ``H`` and ``Hn``.

Search offset
=============

The search offset ``o`` (``SEARCH_OFFSET.OFFSET``, shadowed like every other
configuration register) moves the window of levels that the block evaluates.
The candidates of a pixel are ``d = o + k`` for the window index ``k`` from 0
to ``D - 1``, and configuration check 12 keeps the top disparity
``o + D - 1`` at or below 255. At ``o = 0`` every output is the one that the
block gave without the offset. The rate does not change either, because a
pixel still takes ``G`` groups whatever ``o`` is.

Where the offset acts
---------------------

Most of the engine never sees ``o``. From ``tmk_vagg`` on, every stream
carries window indices. Group ``g`` carries ``k = 16g`` to ``16g + 15``, and
the horizontal pass, the SGM paths, the minimum trees, the uniqueness and
margin tests, refinement and confidence run over ``k`` exactly as they ran over
``d`` before. The ends of the window, ``k = 0`` and ``k = D - 1``, are the
disparities ``o`` and ``o + D - 1``, so the SGM paths leave out the neighbour
terms there and refinement stays integer there without any change. Only the
units that place a right pixel or form a whole disparity take ``o``.

.. list-table::
   :header-rows: 1

   * - Unit
     - What the offset changes
   * - ``tmk_regs``
     - ``SEARCH_OFFSET`` at 0x094 goes into the shadow as
       ``cfg.search_offset``. Check 12 adds the programmed ``OFFSET`` and
       ``NDISP`` fields and fails above 256. ``ID`` reads 0x544D4B12
   * - ``tmk_cwgt``
     - The right invalid flag of output ``x`` is taken from column ``x - o``
       through a delay of ``o`` output steps (see `Right flag delay`_)
   * - ``tmk_vagg``
     - The right codes wait ``o`` column steps in ``tmk_vagg_delay`` before
       they enter the right window, and the lane and the rotation follow
       ``xc - o`` (see `Right-column delay`_)
   * - ``tmk_hagg``, ``tmk_sgm``
     - Nothing
   * - ``tmk_sel``
     - Candidates need ``x - o - k >= 0``. The offset is added to the winner
       and to each right disparity, and right pixels ``W - o`` to ``W - 1``
       leave as invalid right results (see `Selection at an offset`_)
   * - ``tmk_post``
     - A left result waits for right pixel ``x - o``, or leaves at once for
       ``x < o``, and the check compares 8-bit whole disparities (see
       `Release of left results`_)

Right-column delay
------------------

The vertical pass of column step ``xc`` needs the right columns
``xc - o - 127`` to ``xc - o``, while the aggregation ring reads column
``xc``. The right codes of each step (31 rows of 24 bits, 744 bits) therefore
wait ``o`` column steps in ``tmk_vagg_delay``, in front of the right window of
``tmk_vagg``. The window keeps its 128 columns and its split by lane, and
``tmk_lbuf`` with its proved rings does not change. A second read of the
aggregation ring at ``xc - o`` would have saved the 190.5 kbit of the delay,
but it needs three ring slots a pixel (a pixel period of 3 at 16 and 32
levels), a lagging reader in the ring's flow control, new ring proofs and a new
floorplan of ``tmk_lbuf``.

The delay is a ring of 256 entries in one ``tmk_ram_sp``, which the RAM wrapper
puts on three 256x256 macros. It counts the column steps from the frame start
(phantom steps included) and keeps the codes of step ``s`` in entry
``s mod 256``. The codes of step ``s`` are written in the cycle that
``tmk_vagg_issue`` takes the step. The read for step ``s``, of entry
``(s - o) mod 256``, is made in the first cycle after step ``s - 1`` was taken
in which the RAM is free, and ``tmk_vagg_issue`` takes step ``s`` only once
that read has returned. Every read therefore comes after the write of the step
before and before the write of its own step, so even at ``o = 1`` the read
finds the codes written one step earlier, and no read ever meets the entry that
its own step writes. At ``o = 0`` the RAM stays idle and the codes go straight
to the window as they always did. A read and a write a step fit the pixel
period of two cycles at 16 levels, and at 128 levels the read hides in the
eight cycles of a step, so the delay costs no rate.

The ring has 256 entries, although the window spans only 128 columns, so that
every legal ``o`` reads an entry of its own. With 128 entries, ``o = 160`` at
64 levels (legal, because 160 + 64 <= 256) would read entry
``(s - 160) mod 128 = (s - 32) mod 128``, column ``xc - 32``, and every cost of
the frame would be taken against the wrong column. At ``o = 128`` the read would
meet the entry being written, and the order that ``o = 0`` would need (write
first) would return column ``xc`` as ``xc - 128`` and shift the whole frame by
128 levels.

``tmk_vagg_issue`` forms the delayed column ``xr = xc - o`` of each step as a
signed number. A step with ``xr >= 0`` writes its delayed codes into lane
``xr mod 16``, over column ``xr - 128``, and a step with ``xr`` negative writes
no lane, because its delayed codes belong to the row before or to an earlier
frame. In group ``g`` lane ``b`` evaluates window index
``k = 16g + ((xr - b) mod 16)`` against right column ``xr - k``, and
``tmk_vagg_out`` rotates the sums back to window order by ``xr mod 16``. At
``o = 0`` these are the lane and rotation of `Groups`_. Where ``xr - k`` is
negative the lane takes the cost ``N`` of the specification, by position
alone. A lane also drops every column of the row before when column 0 of a row
arrives, as it did before the offset, so no entry needs clearing between rows
or frames.

Right flag delay
----------------

``tmk_sel`` attaches the right invalid flag ``IR`` that arrives with output
pixel ``x`` to the right pixel that enters its ring with that pixel, and with
the offset that right pixel is ``x - o``. ``tmk_cwgt_hweight`` therefore keeps
the flags of the last 256 output pixels in 256 flops, indexed by an 8-bit count
of output pixels from the frame start (the centre entries of its window).
Output ``x`` writes its own column's flag at the count and reads the flag
``o`` outputs back, which belongs to column ``x - o`` of the same row when
``x >= o``. An output with ``x < o`` has no partner and carries no flag, so an
entry left from the row before or from an earlier frame is never read. At
``o = 0`` the flag goes straight through, because the entry to read is the one
being written. The count advances only on output pixels, so the phantom steps
need no special case, and 256 entries give every legal ``o`` an entry of its
own, as in the column delay.

Assertions at the end of ``tmk_cwgt_hweight`` check that the count equals the
raster position of the centre pixel, that every flag read at ``o > 0`` was
written by pixel ``(x - o, y)`` of the current frame (a shadow of each entry
records its writer), that the flag goes through unchanged at ``o = 0``, and
that an output without a partner carries no flag.

Selection at an offset
----------------------

``tmk_sel_head`` forms the reach ``x - o`` of each group as it enters the input
register, with a flag for ``x < o``. Lane ``k`` is a candidate when ``k < D``
and ``k <= x - o``, so a pixel with ``x < o`` has none and all its keys are
masked. The tree, the merge over the groups and the second cost work on window
indices. ``tmk_sel_finish`` adds ``o`` to the winning index in its stage 2,
which gives the whole winner ``d1``, and forms the disparity code from it.
Refinement needs a winning index above 0 and below
``kmax = min(x - o, D - 1)``, so it stays integer at both ends of the window. A pixel without a candidate leaves
invalid at disparity ``o`` with confidence 0.

In the right view, position ``k`` of the ring holds right pixel ``x - o - k``
while left pixel ``x`` is evaluated, and lane ``k`` lowers position ``k`` with
a strict less-than, as before. The ring shifts at every left pixel, also for
``x < o``, but a position that holds a negative right pixel is never a
candidate and never leaves as a result. Once ``x >= o + D - 1`` the entry at
position ``D - 1`` is final after each pixel and leaves as right pixel
``x - o - D + 1``. At a row end the ring goes into the drain buffer
(127 entries), which empties the remaining right pixels up to ``W - o - 1`` in
raster order and then emits right pixels ``W - o`` to ``W - 1`` as invalid
results (``inv_right`` set, disparity ``o``). Every row therefore gives exactly
``W`` right results in raster order, which ``tmk_post`` pairs by position, and
a row with ``W <= o`` gives ``W`` invalid ones. The offset is added to each
right disparity on the way into the output FIFO.

Assertions at the end of ``tmk_sel_head``, ``tmk_sel_finish`` and
``tmk_sel_ring`` check that a pixel has a candidate exactly when ``x >= o``,
that every winner, code and right disparity lies in the window, that a pixel
without a candidate is neither refined nor given a confidence, and that every
row gives ``W`` right results in raster order, invalid exactly from ``W - o``
on.

Release of left results
-----------------------

``tmk_post_lr`` keeps its history of 256 right results indexed by raster
position. A right result of pixels ``W - o`` to ``W - 1`` is counted but not
stored and never held back, because no left pixel reads it. A left result with
``x < o`` leaves the check at once, invalid. A left result with ``x >= o``
waits until right pixel ``x - o`` of its row has arrived. That right pixel is
final once left pixel ``x + D - 1`` has been evaluated, or at the row end, so a
left result waits ``D - 1`` pixels as it did at ``o = 0``, and the history
keeps its depth. A right result is taken only while it lies at most 128
positions past right pixel ``x - o`` of the next left result, and a left result
reads at most ``D - 1`` positions before that pixel, so no entry is overwritten
while a waiting left result can still read it. The check compares
``|d1 - dR|`` in whole 8-bit disparities with ``THRESHOLD``. A frame with
``W <= o`` releases every left result at once and still writes every pixel.

Assertions at the end of ``tmk_post_lr`` check the release rule in both
directions, the lead of the right results, that no stored entry is replaced
while it is needed, and that every winner and right disparity lies in the
window.

Disparity format
----------------

The disparity plane keeps 16 bits with 4 fraction bits and 0xFFFF for invalid,
and its integer part grows from 7 to 8 bits (8.4). A code is
``16 d1 + delta``, at most ``16 x 255`` = 0x0FF0, because a winner at the top
of the window is never refined. A disparity below 128 has the same code as in
the 7.4 format. Inside the block ``d1`` of the left results and the right
disparities carry the whole disparity in ``FullDispWidth`` (8) bits, while
window indices keep ``DispWidth`` (7) bits. The median sorts 16-bit codes as
before, and assertions in ``tmk_post`` and ``tmk_post_median`` check that
every code is 0xFFFF or at most 0x0FF0.

Example
-------

Take a 320-pixel row at 64 levels (``G = 4``) and ``o = 32``. Pixels 0 to 31
have no candidate, pixel 40 has the candidates 32 to 40 (``k`` from 0 to 8),
and every pixel from 95 on has all 64, 32 to 95.

Left pixel 100 is formed at column step 115. At that step the vertical pass of
column 115 takes right columns ``83 - k``, and right column 83 is the one that
the aggregation ring read at step 83 and that left the delay at step 115. It
enters lane ``83 mod 16 = 3``, and the sums are rotated back by 3. Say the
winner is ``k = 60``, so ``d1 = 92`` and the matched right pixel is 8. With a
refinement of -3/16 the code is ``16 x 92 - 3 = 1469`` (0x05BD).

The flag ``IR`` of right pixel 8 left the flag delay with output 40, 32 outputs
later, and entered ring position 0 with left pixel 40. It reaches position 63
with left pixel 103 and leaves final then. ``tmk_post`` holds left pixel 100
until right pixel 68 is final, after left pixel 163, and then reads right pixel
8, 60 positions back in the history. If right columns 0 to 19 lie outside the
source under the invalid outside policy, the flag of right pixel 8 is set and
left pixel 100 is invalid, as the output rule requires.

Right pixels 0 to 224 leave final one per left pixel from left pixel 95 on. At
the row end the drain empties right pixels 225 to 287 (ring positions 62 to 0)
and then sends right pixels 288 to 319 as invalid results, 320 in all.

Known limits
============

``tmk_cwgt`` copies the fields of the vertical step and of the centre word into
``tmk_col_pkt_t`` and ``tmk_centre_pixel_t`` one by one. A field added to one
struct and not the other is therefore caught by lint as an undriven field, not
by the compiler.

``tmk_cwgt_hweight`` has no valid of its own and advances on the column
handshake of ``tmk_cwgt_vweight`` (see `Column steps`_).

``tmk_post_write`` raises no AW during an abort only because the plane packers
offer no burst then. An assertion at the end of ``tmk_post_write`` checks this,
and one at the end of ``tmk_top`` checks from the second cycle between frames
on that no new AW starts.

``tmk_tcache`` stops elaboration at any cache geometry other than the default,
because its stage types in ``tmk_pkg`` are sized from ``TmkDefaultCfg``.
