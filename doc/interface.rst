=========================
Temuka-SDE interface
=========================

Temuka-SDE reads a rectification mesh and a left and a right YUV 4:2:0 frame
from memory, rectifies both frames, matches them with census costs aggregated
under adaptive colour weights, and writes a disparity plane and a confidence
plane back to memory. Software programs it through an APB4 register window and
starts one frame at a time. A mode bit chooses per frame between the
adaptive-support-weight aggregation (ASW mode, the reset value) and semi-global
matching over four paths (SGM mode). A search offset places the 128 levels
that the block evaluates anywhere in a range of 256. This document is the
contract for the RTL, the reference model and the tests. Everything seen at
the ports, in the registers and in memory is defined here, bit for bit. It
specifies release 1.0 of the block with SGM mode and the search offset added,
which the ``ID`` register reports as major version 1, minor version 2. With
the offset at its reset value 0, every output is the same as in version 1.1.

The left image is the reference view. All outputs are in left rectified
coordinates, and left pixel ``x`` matches right pixel ``x - d``.

Ports
=====

One clock and one reset serve the whole block. The APB and AXI ports are packed
structs passed to ``tmk_top`` as type parameters. Their defaults are defined in
``tmk_pkg`` and their field names are fixed, so an integrator may substitute
types of the same field names and widths.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - in
     - ``logic``
     - Clock, 400 MHz target
   * - ``rst_ni``
     - in
     - ``logic``
     - Asynchronous reset, active low, deasserted synchronously to ``clk_i``
   * - ``apb_req_i``
     - in
     - ``apb_req_t``
     - APB4 requester signals
   * - ``apb_rsp_o``
     - out
     - ``apb_rsp_t``
     - APB4 completer signals
   * - ``axi_req_o``
     - out
     - ``axi_req_t``
     - AXI4 manager request channels (AW, W, AR, B and R ready)
   * - ``axi_rsp_i``
     - in
     - ``axi_rsp_t``
     - AXI4 manager response channels
   * - ``irq_o``
     - out
     - ``logic``
     - Level interrupt, driven from a flop

APB4 structs
------------

``tmk_apb_req_t`` holds, from the most significant field down, ``paddr[11:0]``,
``pprot[2:0]``, ``psel``, ``penable``, ``pwrite``, ``pwdata[31:0]`` and
``pstrb[3:0]``. ``tmk_apb_rsp_t`` holds ``pready``, ``prdata[31:0]`` and
``pslverr``.

The register window is 4 KB and every access completes without wait states.
``pready`` comes from a flop that is low in reset and high from the first clock
edge after reset, so a transfer whose setup phase falls in the first cycle
after reset completes normally. ``pprot`` is ignored.
A read returns the register as it stood in the setup phase of the read, and a
write takes effect at the end of its access phase.
``pstrb`` selects the bytes written. A write with ``pstrb[0]`` low does not
trigger the command bits of ``CTRL``, ``INT_STATUS`` or ``REC_ACK``. An offset
with ``paddr[1:0]`` not zero is not in the register map. An access
to an offset that is not in the register map completes with ``pslverr`` high,
reads zero and writes nothing. Writes to read-only registers are ignored
without an error.

AXI4 structs
------------

The address is 32 bits, the data 128 bits and the ID 4 bits. There are no user
signals.

.. list-table::
   :header-rows: 1

   * - Struct
     - Fields, most significant first
   * - ``tmk_axi_ar_t``, ``tmk_axi_aw_t``
     - ``id[3:0]``, ``addr[31:0]``, ``len[7:0]``, ``size[2:0]``, ``burst[1:0]``,
       ``lock``, ``cache[3:0]``, ``prot[2:0]``, ``qos[3:0]``, ``region[3:0]``
   * - ``tmk_axi_w_t``
     - ``data[127:0]``, ``strb[15:0]``, ``last``
   * - ``tmk_axi_b_t``
     - ``id[3:0]``, ``resp[1:0]``
   * - ``tmk_axi_r_t``
     - ``id[3:0]``, ``data[127:0]``, ``resp[1:0]``, ``last``
   * - ``tmk_axi_req_t``
     - ``aw``, ``aw_valid``, ``w``, ``w_valid``, ``b_ready``, ``ar``,
       ``ar_valid``, ``r_ready``
   * - ``tmk_axi_rsp_t``
     - ``aw_ready``, ``ar_ready``, ``w_ready``, ``b_valid``, ``b``, ``r_valid``,
       ``r``

Every burst is INCR (``burst`` = 1) of 16-byte beats (``size`` = 4), with
``cache`` = 4'b0011 and ``lock``, ``prot``, ``qos`` and ``region`` zero. Every
address is 16-byte aligned and no burst crosses a 4 KB boundary.

Reads use the IDs 0 to 15, at most one burst per ID outstanding, so at most 16
read bursts are outstanding. Read data of different IDs may return in any order
and may interleave beat by beat; the block accepts every order. ``r_ready`` is
high from the first clock edge after reset, so the block never stalls the R
channel. A read burst is 4 beats (a cache line) or up to 16 beats (mesh rows).

Writes use ID 0 only, so B responses return in order. ``b_ready`` is high
from the first clock edge after reset. Every W beat has all 16 strobes set. The
block raises ``aw_valid`` only once every beat of the burst is buffered, and it
may present W beats before, with or after their AW handshake, but never before
the cycle in which the burst's ``aw_valid`` rises. A VALID, once raised, stays
high with its payload unchanged until the matching READY.

A response other than OKAY is an error: SLVERR (2) and DECERR (3) on any R beat
or B response end the frame with an error cause (see `Errors and abort`_).
EXOKAY (1) is never expected and is treated as SLVERR.

Reset
-----

``rst_ni`` resets every control flop of the block asynchronously and returns
every register to its reset value. While ``rst_ni`` is low, ``ar_valid``,
``aw_valid``, ``w_valid``, ``r_ready``, ``b_ready``, ``pready`` and ``irq_o``
are low, so no port accepts a transfer. The first cycle after reset may carry
an APB access (see above) and an AXI handshake on any channel the block drives.

After reset the block holds no record of requests issued before it. Responses
to them would have no owner, and W beats owed to an accepted AW could not be
sent. The integrator must therefore do one of the following:

1. reset the block's port on the interconnect together with the block, so that
   every transaction in flight is dropped, or
2. have software write ``CTRL.ABORT`` and wait for ``STATUS.IDLE`` before
   asserting ``rst_ni``.

RAM contents are not reset. Nothing in the block depends on them after reset
or at frame start.

Memory formats
==============

Every plane is a set of rows, and row ``y`` starts at ``base + y * stride``.
Every base and stride is a multiple of 64 bytes. Address arithmetic is modulo
2^32. Software must place every plane so that it does not wrap the top of the
address space; the block does not check this.

Source planes
-------------

The source frames have the same width ``W`` and height ``H`` as the output.

.. list-table::
   :header-rows: 1

   * - Plane
     - Registers
     - Row bytes
     - Pixel
   * - Left luma
     - ``SRC_LY_BASE``, ``SRC_LY_STRIDE``
     - ``W``
     - ``Y(x, y)`` at byte ``x``
   * - Left chroma
     - ``SRC_LUV_BASE``, ``SRC_LUV_STRIDE``
     - ``W``
     - ``U(i, j)`` at byte ``2i``, ``V(i, j)`` at byte ``2i + 1`` of row ``j``
   * - Right luma
     - ``SRC_RY_BASE``, ``SRC_RY_STRIDE``
     - ``W``
     - ``Y(x, y)`` at byte ``x``

The chroma plane is interleaved (U then V) with ``W/2`` by ``H/2`` samples.
Chroma sample ``(i, j)`` is sited on luma sample ``(2i, 2j)``. The block never
reads right chroma.

The block reads source data in 64-byte lines. A line read of row ``y`` lies in
``[base + y * stride, base + y * stride + roundup64(W))``, so bytes beyond the
row end up to the next multiple of 64 may be read. They never affect a result.

Mesh
----

Each camera has its own mesh of ``(W/16 + 1)`` by ``(H/16 + 1)`` nodes. Node
``(n, m)`` gives the source position of output pixel ``(16n, 16m)``. A node is
8 bytes: a signed 32-bit ``x`` followed by a signed 32-bit ``y``, both
little-endian, in units of 1/64 source pixel. Integer positions are pixel
centres, so the identity mesh is ``node(n, m) = (1024 n, 1024 m)``.

Node row ``m`` starts at ``MESH_base + m * MESH_stride`` and node ``n`` at byte
``8n`` of it. The block reads a node row as ``ceil((W/2 + 8) / 16)`` beats from
the row start, so it may read up to 8 bytes beyond the last node.

Output planes
-------------

.. list-table::
   :header-rows: 1

   * - Plane
     - Registers
     - Row bytes
     - Pixel
   * - Disparity
     - ``OUT_DISP_BASE``, ``OUT_DISP_STRIDE``
     - ``2W``
     - 16-bit little-endian at byte ``2x``, 8.4 fixed point, 0xFFFF invalid
   * - Confidence
     - ``OUT_CONF_BASE``, ``OUT_CONF_STRIDE``
     - ``W``
     - 8-bit at byte ``x``

A valid disparity is the disparity in pixels times 16. Its range is ``16 o``
to ``16 (o + D - 1)``, at most 4080 (0x0FF0), because a winner at either end of
the search window is never refined (see `Search window`_). A disparity below
128 has the same code as in the 7.4 format of version 1.1. The confidence of
an invalid pixel is 0. Within a frame the block writes exactly the row bytes of
every row once, in raster order of addresses per plane, and writes nothing
else. The bursts of the two planes may interleave in any order. Bytes between the row end and the
next row are never written.

Registers
=========

All registers are 32 bits wide. Fields not listed read zero and ignore writes.
The base and stride registers store all 32 bits, and their alignment is
checked at launch.
The configuration registers (offsets 0x020 to 0x15C) are working copies.
Writing them never affects a running frame, because the block copies all of
them into a shadow at frame launch (see `Frame sequence`_).

Register map
------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x544D4B12
     - Block identifier and version
   * - 0x004
     - ``CTRL``
     - WO
     - 0
     - Commands, read as zero
   * - 0x008
     - ``STATUS``
     - RO
     - 0x8
     - Sequencer state
   * - 0x00C
     - ``INT_STATUS``
     - RW1C
     - 0
     - Interrupt status
   * - 0x010
     - ``INT_ENABLE``
     - RW
     - 0
     - Interrupt enables, same bits as ``INT_STATUS``
   * - 0x014
     - ``REC_ACK``
     - RW1C
     - 0
     - Frame record state and acknowledge
   * - 0x018
     - ``SEQ``
     - RO
     - 0
     - Sequence number that the next launched frame will carry
   * - 0x020
     - ``FRAME_WIDTH``
     - RW
     - 1280
     - ``[10:0]`` output and source width ``W``
   * - 0x024
     - ``FRAME_HEIGHT``
     - RW
     - 800
     - ``[10:0]`` output and source height ``H``
   * - 0x028
     - ``NDISP``
     - RW
     - 128
     - ``[7:0]`` number of disparity levels
   * - 0x02C
     - ``OUTSIDE``
     - RW
     - 1
     - ``[0]`` POLICY, 0 replicate, 1 invalid
   * - 0x030
     - ``SRC_LY_BASE``
     - RW
     - 0
     - Left luma base
   * - 0x034
     - ``SRC_LY_STRIDE``
     - RW
     - 1280
     - Left luma stride
   * - 0x038
     - ``SRC_LUV_BASE``
     - RW
     - 0
     - Left chroma base
   * - 0x03C
     - ``SRC_LUV_STRIDE``
     - RW
     - 1280
     - Left chroma stride
   * - 0x040
     - ``SRC_RY_BASE``
     - RW
     - 0
     - Right luma base
   * - 0x044
     - ``SRC_RY_STRIDE``
     - RW
     - 1280
     - Right luma stride
   * - 0x048
     - ``MESH_L_BASE``
     - RW
     - 0
     - Left mesh base
   * - 0x04C
     - ``MESH_L_STRIDE``
     - RW
     - 704
     - Left mesh stride
   * - 0x050
     - ``MESH_R_BASE``
     - RW
     - 0
     - Right mesh base
   * - 0x054
     - ``MESH_R_STRIDE``
     - RW
     - 704
     - Right mesh stride
   * - 0x058
     - ``OUT_DISP_BASE``
     - RW
     - 0
     - Disparity plane base
   * - 0x05C
     - ``OUT_DISP_STRIDE``
     - RW
     - 2560
     - Disparity plane stride
   * - 0x060
     - ``OUT_CONF_BASE``
     - RW
     - 0
     - Confidence plane base
   * - 0x064
     - ``OUT_CONF_STRIDE``
     - RW
     - 1280
     - Confidence plane stride
   * - 0x068
     - ``CENSUS_COUNT``
     - RW
     - 6
     - ``[4:0]`` number of census points ``N``
   * - 0x06C
     - ``WEIGHT_SHIFT``
     - RW
     - 1
     - ``[2:0]`` colour distance shift
   * - 0x070 to 0x07C
     - ``WEIGHT_TABLE0`` to ``WEIGHT_TABLE3``
     - RW
     - see below
     - Weight codes, entry ``k`` in register ``k / 8``, bits
       ``[4(k mod 8) + 2 : 4(k mod 8)]``; the places of entries 30 and 31
       read zero and ignore writes
   * - 0x080
     - ``UNIQUENESS``
     - RW
     - 0x0010
     - ``[7:0]`` RATIO, the uniqueness ratio ``r``, and ``[15:8]`` FLOOR,
       the margin floor ``f``
   * - 0x084
     - ``LR_CTRL``
     - RW
     - 0x101
     - ``[0]`` ENABLE, ``[14:8]`` THRESHOLD
   * - 0x088
     - ``POST_CTRL``
     - RW
     - 0x3
     - ``[0]`` MEDIAN enable, ``[1]`` REFINE enable
   * - 0x08C
     - ``CONF_CTRL``
     - RW
     - 0
     - ``[2:0]`` GAIN
   * - 0x090
     - ``SGM_CTRL``
     - RW
     - 0x00020000
     - ``[0]`` MODE, 0 ASW, 1 SGM, ``[14:8]`` P1 and ``[22:16]`` P2, the
       penalties of SGM mode
   * - 0x094
     - ``SEARCH_OFFSET``
     - RW
     - 0
     - ``[7:0]`` OFFSET, the search offset ``o``
   * - 0x100 to 0x15C
     - ``CENSUS_POINT0`` to ``CENSUS_POINT23``
     - RW
     - see below
     - ``[3:0]`` DX, ``[11:8]`` DY, both signed
   * - 0x200 to 0x220
     - record 0
     - RO
     - 0
     - Frame record 0, layout below
   * - 0x240 to 0x260
     - record 1
     - RO
     - 0
     - Frame record 1, layout below

Command and status bits
-----------------------

.. list-table::
   :header-rows: 1

   * - Register
     - Bit
     - Name
     - Meaning
   * - ``ID``
     - 31:8
     - BLOCK
     - 0x544D4B, the letters TMK in ASCII
   * - ``ID``
     - 7:4
     - MAJOR
     - Major version, 1 in this release
   * - ``ID``
     - 3:0
     - MINOR
     - Minor version, 2 in this release
   * - ``CTRL``
     - 0
     - START
     - Writing 1 requests a frame (see `Frame sequence`_)
   * - ``CTRL``
     - 1
     - ABORT
     - Writing 1 cancels a pending start and aborts the running frame
   * - ``STATUS``
     - 0
     - BUSY
     - A frame is running or aborting
   * - ``STATUS``
     - 1
     - ABORTING
     - The running frame has an error cause and is draining
   * - ``STATUS``
     - 2
     - PENDING
     - A start is pending
   * - ``STATUS``
     - 3
     - IDLE
     - No frame, no pending start, no read or write outstanding
   * - ``STATUS``
     - 4
     - HOLD
     - The pending start waits for its record to be acknowledged
   * - ``INT_STATUS``
     - 0
     - DONE
     - A frame ended, with or without an error
   * - ``INT_STATUS``
     - 1
     - ERROR
     - A frame ended with a nonzero cause
   * - ``INT_STATUS``
     - 2
     - OVERRUN
     - A START was written while a start was pending
   * - ``REC_ACK``
     - 0, 1
     - FULL0, FULL1
     - Record 0 or 1 holds a frame not yet acknowledged; writing 1 clears it

``irq_o`` is the OR of ``INT_STATUS & INT_ENABLE``, registered, so it follows a
change of either register one cycle later.

Frame records
-------------

The block keeps two frame records. A frame with sequence number ``s`` writes
record ``s mod 2`` when it ends and sets that record's FULL bit. The record
holds until software acknowledges it by writing 1 to its bit of ``REC_ACK``, and
a frame is not launched while the record it will write is full (see `Frame
sequence`_). Offsets are from the record base (0x200 or 0x240).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Content
   * - 0x00
     - ``REC_SEQ``
     - Sequence number of the frame
   * - 0x04
     - ``REC_CAUSE``
     - Error cause bits, zero for a good frame
   * - 0x08
     - ``REC_CFG_ERR``
     - Failed configuration checks, zero unless CAUSE.CONFIG
   * - 0x0C
     - ``REC_CYCLES``
     - Cycles from launch to the end of the frame, E − L for a launch in cycle
       L and an end in cycle E, so a frame that fails a configuration check
       reports 1
   * - 0x10
     - ``REC_RD_BURSTS``
     - AR handshakes of the frame
   * - 0x14
     - ``REC_WR_BURSTS``
     - AW handshakes of the frame
   * - 0x18
     - ``REC_MISS_LEFT``
     - 64-byte line reads of the left luma and chroma planes
   * - 0x1C
     - ``REC_MISS_RIGHT``
     - 64-byte line reads of the right luma plane
   * - 0x20
     - ``REC_INVALID``
     - Output pixels written as 0xFFFF

The counters are 32 bits, start at zero at launch and saturate at 0xFFFFFFFF.
In a frame that ended with a cause they count what happened up to its end and
are otherwise undefined, and ``REC_INVALID`` may include pixels that were never
written.

.. list-table::
   :header-rows: 1

   * - ``REC_CAUSE`` bit
     - Name
     - Set by
   * - 0
     - CONFIG
     - The shadow configuration failed a check, the frame did not run
   * - 1
     - ABORT
     - ``CTRL.ABORT`` while the frame was running
   * - 2
     - RD_SLVERR
     - An R beat with SLVERR or EXOKAY
   * - 3
     - RD_DECERR
     - An R beat with DECERR
   * - 4
     - WR_SLVERR
     - A B response with SLVERR or EXOKAY
   * - 5
     - WR_DECERR
     - A B response with DECERR

Configuration checks
--------------------

At launch the shadow configuration is checked. Each failed check sets its bit
of ``REC_CFG_ERR``, and all checks are evaluated on the programmed values.

.. list-table::
   :header-rows: 1

   * - Bit
     - Check
   * - 0
     - ``W`` is a multiple of 16 from 16 to 1280
   * - 1
     - ``H`` is a multiple of 16 from 16 to 800
   * - 2
     - ``NDISP`` is a multiple of 16 from 16 to 128
   * - 3
     - ``SRC_LY_BASE`` and ``SRC_LY_STRIDE`` are multiples of 64 and the stride
       is at least ``W``
   * - 4
     - ``SRC_LUV_BASE`` and ``SRC_LUV_STRIDE`` are multiples of 64 and the
       stride is at least ``W``
   * - 5
     - ``SRC_RY_BASE`` and ``SRC_RY_STRIDE`` are multiples of 64 and the stride
       is at least ``W``
   * - 6
     - ``MESH_L_BASE`` and ``MESH_L_STRIDE`` are multiples of 64 and the stride
       is at least ``8 (W/16 + 1)``
   * - 7
     - ``MESH_R_BASE`` and ``MESH_R_STRIDE`` as for bit 6
   * - 8
     - ``OUT_DISP_BASE`` and ``OUT_DISP_STRIDE`` are multiples of 64 and the
       stride is at least ``2W``
   * - 9
     - ``OUT_CONF_BASE`` and ``OUT_CONF_STRIDE`` are multiples of 64 and the
       stride is at least ``W``
   * - 10
     - ``CENSUS_COUNT`` is from 1 to 24
   * - 11
     - DX and DY of census points 0 to ``min(N, 24) - 1`` lie in [-3, 3]
   * - 12
     - ``SEARCH_OFFSET.OFFSET + NDISP`` is at most 256, so the top disparity
       ``o + D - 1`` is at most 255

``W / 16`` in bit 6 and 7 is ``W >> 4``. A frame that fails any check ends
without a single memory access and without affecting any unit.

Reset values
------------

The reset values form a legal configuration: 1280 by 800 at 128 levels, every
base 0, the smallest legal strides, the default census pattern and weight table
below, uniqueness ratio 16 and margin floor 0 (the margin test off), the
left-right check on with threshold 1, the median and refinement on, confidence
gain 0, the invalid outside policy, ASW mode with the SGM penalties
P1 = 0 and P2 = 2, and search offset 0.

The default census pattern has six points:

.. list-table::
   :header-rows: 1

   * - Point
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
   * - (DX, DY)
     - (-2, -3)
     - (2, -3)
     - (-3, 0)
     - (3, 0)
     - (-2, 3)
     - (2, 3)

Points 6 to 23 reset to (0, 0). The default weight table holds code 7 for
distance 0, 6 for 1 to 4, 5 for 5 to 9, 4 for 10 to 14, 3 for 15 to 19, 2 for
20 to 24 and 1 for 25 to 29, that is weight 64, 32, 16, 8, 4, 2 and 1. So
``WEIGHT_TABLE0`` resets to 0x55566667, ``WEIGHT_TABLE1`` to 0x34444455,
``WEIGHT_TABLE2`` to 0x22223333 and ``WEIGHT_TABLE3`` to 0x00111112. The
default distance shift is 1.

Algorithm
=========

This section defines every output bit. All arithmetic is on integers of
unlimited width unless a width is given, ``>>`` on a signed value is an
arithmetic shift (floor), and ``clamp(v, lo, hi)`` is ``min(max(v, lo), hi)``.
``N`` is ``CENSUS_COUNT``, ``D`` is ``NDISP`` and ``o`` is
``SEARCH_OFFSET.OFFSET``.

Rectification
-------------

Each camera is rectified through its own mesh. For output pixel ``(x, y)`` let
``n = x >> 4``, ``fx = x & 15``, ``m = y >> 4`` and ``fy = y & 15``, and let
``A``, ``B``, ``C`` and ``E`` be the nodes ``(n, m)``, ``(n+1, m)``,
``(n, m+1)`` and ``(n+1, m+1)``. For each coordinate separately::

    S  = (16-fx)(16-fy) A + fx (16-fy) B + (16-fx) fy C + fx fy E
    p  = (S + 128) >> 8

``(px, py)`` is the source position in 1/64 pixel. The pixel is *outside* when
``px < 0``, ``px > 64 (W-1)``, ``py < 0`` or ``py > 64 (H-1)``. Nodes may hold
any 32-bit value, and no intermediate wraps.

Luma is sampled at ``(px, py)``. With ``ix = px >> 6``, ``ax = px & 63``,
``iy = py >> 6`` and ``ay = py & 63``, the four taps are at columns
``clamp(ix, 0, W-1)`` and ``clamp(ix+1, 0, W-1)`` and rows ``clamp(iy, 0, H-1)``
and ``clamp(iy+1, 0, H-1)``, so every read stays inside the plane. With ``T00``,
``T10``, ``T01`` and ``T11`` the taps at (first column, first row), (second
column, first row), (first column, second row) and (second column, second
row)::

    value = ((64-ax)(64-ay) T00 + ax (64-ay) T10 + (64-ax) ay T01 + ax ay T11
             + 2048) >> 12

The left camera also samples chroma at ``(qx, qy) = (px >> 1, py >> 1)`` in
1/64 chroma pixel, with the same formula on the chroma plane, taps clamped to
``[0, W/2-1]`` and ``[0, H/2-1]``, and U and V interpolated separately. The
right camera samples luma only.

The outside policy decides what an outside pixel carries. With POLICY 0
(replicate) the interpolated value is used and the pixel is valid. With POLICY 1
(invalid) the same value is used and the pixel carries an invalid flag. The
flag is kept per camera (``inv_left``, ``inv_right``) and comes from the luma
position only. Invalid flags never change a census code, a cost or a weight.
They act only at the output (see `Output`_).

The rectified frames are ``YL``, ``UL``, ``VL`` and ``YR``, each ``W`` by
``H``, with the flags ``IL`` and ``IR``.

Census
------

The census code of pixel ``(x, y)`` in camera ``c`` is 24 bits. Bit ``k`` for
``k < N`` is::

    bit k = Yc(clamp(x + DXk, 0, W-1), clamp(y + DYk, 0, H-1)) < Yc(x, y)

and bits ``N`` to 23 are zero. The cost of pixel ``(x, y)`` at disparity ``d``
is::

    C(x, y, d) = popcount(codeL(x, y) XOR codeR(x - d, y))   if x - d >= 0
    C(x, y, d) = N                                            if x - d < 0

A cost is at most 24.

Weights
-------

The colour distance between left pixels ``p`` and ``q`` is::

    dist(p, q) = (|YL(p) - YL(q)| + |UL(p) - UL(q)| + |VL(p) - VL(q)|) >> WEIGHT_SHIFT

and the weight is ``w(p, q) = code == 0 ? 0 : 1 << (code - 1)`` with
``code = WEIGHT_TABLE[dist]`` for ``dist < 30`` and ``code = 0`` beyond. A
weight is 0 or a power of two from 1 to 64. There is no proximity weight.

Aggregation
-----------

The vertical pass sums 31 rows of costs under weights to the centre row::

    V(x, y, d) = sum over j = -15..15 with 0 <= y+j < H of
                 w((x, y), (x, y+j)) * C(x, y+j, d)

The horizontal pass sums 31 columns of vertical sums under weights to the
centre column::

    H(x, y, d) = sum over i = -15..15 with 0 <= x+i < W of
                 w((x, y), (x+i, y)) * V(x+i, y, d)

Rows and columns outside the frame contribute nothing. ``V`` is at most
24 x 64 x 31 = 47,616 (16 bits) and ``H`` at most 94,470,144 (27 bits).
Nothing saturates.

Semi-global mode
----------------

In SGM mode (``SGM_CTRL.MODE`` = 1) the aggregation above is replaced by path
costs along four directions, and the sum ``S`` of the four takes the place of
``H`` in every later section. The cost is the census cost ``C(x, y, d)`` of the
pixel alone, as defined in `Census`_, including the cost ``N`` of a right
column left of column 0. No weight enters it. ``P1`` and ``P2`` are
``SGM_CTRL.P1`` and ``SGM_CTRL.P2``, each from 0 to 127, and any pair is
legal, ``P1`` above ``P2`` included.

The four paths are numbered by the neighbour ``q = p - r`` that they come
from. For pixel ``p = (x, y)``:

.. list-table::
   :header-rows: 1

   * - Path
     - Predecessor ``q``
     - ``q`` lies outside the frame when
   * - 0
     - ``(x-1, y)``
     - ``x = 0``
   * - 1
     - ``(x-1, y-1)``
     - ``x = 0`` or ``y = 0``
   * - 2
     - ``(x, y-1)``
     - ``y = 0``
   * - 3
     - ``(x+1, y-1)``
     - ``x = W-1`` or ``y = 0``

For ``d`` in the search window, from ``o`` to ``o + D - 1`` (see `Search
window`_), when ``q`` lies outside the frame::

    L_r(p, d) = C(p, d)

and otherwise::

    A_r(p, d) = min(L_r(q, d), L_r(q, d-1) + P1, L_r(q, d+1) + P1)
    M_r(q)    = min over e = o..o+D-1 of L_r(q, e)
    L_r(p, d) = C(p, d) + min(A_r(p, d) - M_r(q), P2)

where the term ``L_r(q, d-1) + P1`` is left out at ``d = o`` and the term
``L_r(q, d+1) + P1`` at ``d = o + D - 1``. Only disparities of the window take
part, whatever ``x`` is, each with its cost as defined in `Census`_. A path therefore starts afresh with ``L_r = C`` at column 0
(paths 0 and 1), at column ``W-1`` (path 3) and in row 0 (paths 1 to 3), and
nothing is carried from one frame to the next. The sum is::

    S(x, y, d) = L_0 + L_1 + L_2 + L_3

Because ``A_r(p, d) >= M_r(q)``, every ``L_r`` lies in ``[0, N + P2]``, at most
24 + 127 = 151 (8 bits), and ``S`` is at most 604 (10 bits), whatever ``P1``
is. Nothing saturates.

The winner, the second cost, the uniqueness test, refinement and confidence
work on ``S`` as written for ``H``. The total weight of a pixel has no meaning
without weights, so in SGM mode ``Wt(x, y)`` is 512 for every pixel. Then
``e = 9`` and ``r = 512`` in `Right view`_, so ``Hn = S`` and the right view
compares ``S`` itself, and the margin test fails when ``C2 - C1 < f``, a floor
in units of ``S``. Invalid flags, the left-right check, the median and the
output planes are the same in both modes.

The mode, ``P1`` and ``P2`` are shadowed like every configuration register, so
a frame runs in one mode from launch to end.

Search window
-------------

The block evaluates ``D`` disparities a pixel, ``d = o + k`` for the window
index ``k`` from 0 to ``D - 1``, so the window runs from ``o`` to the top
disparity ``o + D - 1``, which is at most 255 (configuration check 12). With
``o = 0`` the window is that of version 1.1. A disparity outside the window is
never evaluated, neither as a candidate nor as a neighbour in refinement or in
a path of SGM mode.

A candidate must match a right pixel inside the frame, ``x - d >= 0``. A pixel
with ``x < o`` therefore has *no candidate*: its output is invalid, its
confidence is 0 (see `Output`_), and it takes no part in the right view. The
costs of its window are still formed, and in SGM mode its path costs are still
carried to its neighbours.

For example, at ``o = 32`` and ``D = 64`` pixel ``x = 40`` has the candidates
32 to 40, pixel ``x = 200`` the candidates 32 to 95, and pixels 0 to 31 have
none.

Winner and second cost
----------------------

For output pixel ``(x, y)`` with ``x >= o`` the candidates are ``d`` from ``o``
to ``dmax = min(o + D - 1, x)``. The winner ``d1`` is the lowest candidate of
minimum ``H``, and ``C1 = H(x, y, d1)``. The second cost ``C2`` is the minimum ``H``
over the candidates with ``|d - d1| >= 2``. When there is no such candidate,
``C2`` does not exist.

The uniqueness test is off when ``r`` = ``UNIQUENESS.RATIO`` is 0. For ``r`` from 1 to
255 it fails when ``C2`` exists and ``256 C1 >= (256 - r) C2``. A tie between
``C1`` and ``C2`` therefore fails at every nonzero ratio, a tie at 0 included.
In a uniform gray frame every census code is 0, so ``H(x, y, d)`` is 0 exactly
when no column of the window reaches left of column 0 at ``d``, that is for
``d <= max(0, x - 15)``. ``H`` never falls as ``d`` grows, so ``d1 = o`` at
every pixel with a candidate. At ``o = 0`` the test, when on, fails at every
pixel with ``x >= 17``, where ``C2`` ties with ``C1`` at 0, and passes at every
other pixel. With an offset it fails at every pixel with ``x >= o + 17`` for
the same reason. At ``o <= x < o + 17`` ``C2`` is ``H(o + 2)`` where that is
a candidate, and it exceeds ``C1`` when the weight of distance 0 is nonzero. The
test then passes where ``C1`` is 0 (``x >= o + 15``), and elsewhere the ratio
decides. For example, a 64 by 16 gray frame at 16 levels and ``o = 20`` keeps
pixels 20 to 36 valid at ratio 16, and only pixels 20, 21, 35 and 36 at ratio
255. With the test off it fails at no pixel with a candidate.

The margin test compares the gap between the two costs with the total weight
``Wt`` of the pixel, defined in section "Right view". With ``f`` =
``UNIQUENESS.FLOOR`` it fails when ``C2`` exists and ``512 (C2 - C1) < f Wt``.
Because ``H / Wt`` is the weighted mean Hamming cost of the window, ``f`` is the
smallest gap in mean cost that a valid pixel must show, in steps of 1/512 of a
bit. With ``f = 0`` the test never fails. The ratio test alone passes a pixel
whose costs are all large and whose best two differ by a few percent, which is
common in repeated texture, and the margin test rejects it.

Refinement
----------

With REFINE enabled and ``o < d1 < dmax``, let ``Cm = H(d1-1)`` and
``Cp = H(d1+1)``. Then ``den = Cm + Cp - 2 C1`` is at least 1, because the tie
rule makes ``Cm > C1``, and::

    num   = Cm - Cp
    delta = sign(num) * floor((16 |num| + den) / (2 den))
    disp  = 16 d1 + delta

``delta`` is the parabola's vertex offset ``num / (2 den)`` in 1/16 pixel,
rounded half away from zero, so it lies in [-8, 8]. In every other case
(``d1 = o``, ``d1 = dmax`` or REFINE disabled) ``disp = 16 d1``. The
refinement therefore stays integer at both ends of the search window, whatever
``o`` is, because the neighbour outside the window was never evaluated.

Confidence
----------

``conf = 0`` when the pixel has no candidate, or when ``C2`` does not exist or
is 0. Otherwise::

    q    = floor(256 (C2 - C1) / C2)
    conf = min(255, q << GAIN)

Right view
----------

The right view reuses the left costs, but each candidate belongs to a different
left pixel, and the sums of two left pixels differ in their total weight. A
textured pixel with few similar neighbours has a small total weight and would
win every right pixel it can reach. The right view therefore compares costs
normalized by the total weight of their left pixel. The column weight and the
total weight are::

    Sv(x, y) = sum over j = -15..15 with 0 <= y+j < H of w((x, y), (x, y+j))
    Wt(x, y) = sum over i = -15..15 with 0 <= x+i < W of
               w((x, y), (x+i, y)) * Sv(x+i, y)

``Sv`` is at most 1,984 (11 bits) and ``Wt`` at most 3,936,256 (22 bits). For
``Wt > 0`` let ``e = floor(log2 Wt)`` and ``r = floor(2^(e+9) / Wt)``, so that
``256 <= r <= 512``, and::

    Hn(x, y, d) = (H(x, y, d) * r) >> e

For ``Wt = 0`` every ``H`` of the pixel is 0 and ``Hn`` is 0. ``Hn`` is at most
24 x 512 = 12,288 (14 bits). The right disparity of right pixel ``(xr, y)``
with ``xr <= W - 1 - o`` is::

    dR(xr, y) = lowest d in [o, min(o + D - 1, W - 1 - xr)] of minimum Hn(xr + d, y, d)

It is an integer from ``o`` to ``o + D - 1``. Right pixels ``W - o`` to
``W - 1`` are matched by no left pixel of their row and have no right
disparity. No left pixel needs one, because ``x - d <= W - 1 - o`` for every
candidate. The left winner, the second cost, refinement and confidence
use ``H`` itself, because normalizing by a per-pixel constant would not change
the left winner.

Output
------

The pre-median disparity ``P(x, y)`` is invalid when any of these holds, and
``disp`` otherwise:

1. the pixel has no candidate (``x < o``),
2. the uniqueness test fails,
3. the margin test fails,
4. ``IL(x, y)`` is set,
5. ``IR(x - d1, y)`` is set,
6. LR ENABLE is set and ``|d1 - dR(x - d1, y)| > THRESHOLD``.

``d1`` and ``dR`` are whole disparities, offset included, and ``x - d1`` is the
right pixel that the winner matches.

With MEDIAN disabled the output is ``P``. With MEDIAN enabled an invalid
``P(x, y)`` stays invalid. For a valid ``P(x, y)`` the block collects the valid
``P`` values of the 3x3 neighbourhood that lie inside the frame (the centre
included), sorts the ``n`` values ascending, and outputs the one at index
``(n - 1) >> 1`` counting from 0. For an even ``n`` that is the lower of the two
middle values. The median uses pre-median values only.

The disparity plane holds the output, 0xFFFF where invalid. The confidence
plane holds ``conf`` where the output is valid and 0 where it is invalid.

Frame sequence
==============

Software programs the configuration registers and writes ``CTRL.START``. The
start becomes pending. A pending start is *launched* in the first cycle in
which no frame is running or aborting and record ``SEQ mod 2`` is not full.
While it waits only for the record, ``STATUS.HOLD`` is set.

At launch the block copies every configuration register into the shadow, takes
the frame's sequence number from ``SEQ`` and increments ``SEQ``, zeroes the
counters and checks the shadow. If a check fails, the frame ends at once with
cause CONFIG. Otherwise the units clear their per-frame state (cache tags, node
rows, ring pointers, windows) and the frame runs.

A frame ends when the last B response of both output planes has returned, or
after an error or abort once nothing is outstanding (see `Errors and abort`_).
A frame that ends normally has no read burst outstanding either, because every
read of the frame feeds its output.
At the end the block writes record ``seq mod 2`` (sequence number, cause,
configuration errors, counters), sets its FULL bit, and sets
``INT_STATUS.DONE``, and ``INT_STATUS.ERROR`` when the cause is nonzero.

A START written while a frame is running or aborting becomes pending, and the
new configuration takes effect at that launch. This is how software
reconfigures between frames without a gap. A START written while a start is
already pending sets ``INT_STATUS.OVERRUN`` and is otherwise dropped.

Because a frame writes only its own record and a launch waits for that record
to be free, a frame that ends shortly after its predecessor (for example with
CONFIG, or with an early DECERR) can never overwrite the predecessor's record.
A driver that runs frames back to back must acknowledge each record after
reading it. Note that a driver that never acknowledges gets two frames and then
a start held in HOLD.

Errors and abort
----------------

An R or B error response, or ``CTRL.ABORT`` while a frame runs, gives the frame
a cause and puts it into ABORTING. Further errors while running or aborting add
their cause bits. New AR and AW requests stop a fixed number of cycles after
the event (see the table below). A request whose VALID is already high stays up
until its READY and counts as issued, and a burst whose AW is issued or whose
``aw_valid`` is up sends all its W beats. Every outstanding R beat and B
response is accepted. All other units drop their per-frame state. The frame
ends when no read burst and no write burst is outstanding and no W beat is
owed. The output planes of an aborted frame are partly written, and only inside
the planes.

A new request is presented in a cycle in which ``ar_valid`` or ``aw_valid`` is
high and was low, or was handshaken, in the cycle before. Counting the cycle of
the event as cycle 0, the last cycle in which a new request can be presented
is:

.. list-table::
   :header-rows: 1

   * - Event in cycle 0
     - Last new request
   * - R beat handshaken with a response other than OKAY
     - Cycle 3
   * - B response handshaken with a response other than OKAY
     - Cycle 2
   * - Access phase of an APB write to ``CTRL`` with ABORT set and ``pstrb[0]``
       high (``psel``, ``penable`` and ``pready`` high)
     - Cycle 1

The bound does not depend on any READY or on the state of the memory. From the
cycle after it until a frame is launched again, ``ar_valid`` and ``aw_valid``
are high only for requests presented by then, each held until its READY, and
``w_valid`` is high only for W beats of those bursts. For an event that meets
an aborting frame new requests have already stopped, and a frame that ends
normally presents no request after its end. How long an aborting frame takes to
end depends on the memory alone.

``STATUS.ABORTING`` is set from cycle 3 after an R error, from cycle 2 after a
B error and from cycle 1 after the ABORT write, unless the frame has ended by
then, and it stays set until the frame ends.

An AXI error keeps a pending start, which launches once the failed frame has
ended. ``CTRL.ABORT`` cancels a pending start in every state. So a driver that
writes ABORT and waits for ``STATUS.IDLE`` knows that nothing of the block is
left in flight and that no frame will launch.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - START written in the cycle a frame ends
     - The START becomes pending and launches the next cycle if its record is
       free. No OVERRUN.
   * - START written in the cycle a pending start launches
     - The launched frame is the earlier start, the new START becomes pending
   * - ABORT written in the cycle a pending start would launch
     - The start is cancelled and no frame launches
   * - START and ABORT in one write
     - ABORT is applied and the START is ignored
   * - ABORT while idle
     - Cancels a pending start if there is one, otherwise no effect
   * - ABORT while aborting
     - Cancels a pending start if there is one, no other effect, no new cause
   * - START while aborting
     - Becomes pending and launches after the aborted frame ends
   * - ABORT in the cycle a frame ends normally
     - The frame ends with its cause (zero if there was no error), ABORT only
       cancels a pending start
   * - AXI error in the cycle a frame ends
     - Cannot happen, because the frame ends after its last response
   * - W1C write and hardware set of the same bit in one cycle
     - The bit is set
   * - ``REC_ACK`` write and the end of a frame writing that record in one cycle
     - The record is written and FULL is set
   * - Configuration write during a frame
     - Changes the working register only, used at the next launch
   * - Configuration write in the cycle a pending start launches
     - The frame launches with the value before the write, and the write is
       used at the next launch
   * - Read data of different IDs interleaved
     - Accepted in any order and interleaving
   * - Two errors in one cycle
     - Both cause bits are set
   * - ``SGM_CTRL`` written while a frame runs and a start is pending
     - The running frame keeps its mode and penalties, and the pending frame
       launches with the new ones
   * - ``SEARCH_OFFSET`` written while a frame runs and a start is pending
     - The running frame keeps its offset, and the pending frame launches with
       the new one
   * - A read and a write of the right-column delay in one pixel period (inside
       the block, at ``o > 0``)
     - They never meet on one entry. The read of a period returns the column
       written ``o`` periods before and comes before the period's own write,
       and at ``o = 0`` the delay is bypassed
   * - A path-memory read and a write of the same column in one cycle (SGM
       mode, inside the block)
     - Cannot happen. Each path memory has a read slot and a write slot in
       alternate cycles, and a read of column ``x`` for row ``y`` always
       returns the path vector that row ``y-1`` wrote there

Throughput and latency
======================

The block evaluates 16 disparities a cycle, so at 128 levels a pixel takes 8
cycles before stalls. Throughput is measured at the write port as cycles per
output pixel in steady state. The test frame is 1280 by 96 at 128 levels, and
the interval runs from the W handshake of the beat carrying disparity pixel
(0, 16) to that of the beat carrying pixel (1279, 63), that is 48 rows while the
block still reads source rows. The result is the interval in cycles divided by
48 x 1280. The memory model adds 100 cycles of latency to every burst and drops
each READY with probability 25%.

.. list-table::
   :header-rows: 1

   * - Mesh
     - Limit, cycles per pixel
   * - Identity
     - 8.5
   * - Sources moved up to 40 rows
     - 10

The limits are the same in SGM mode and at every search offset. The tests also report the whole-frame figure (launch to DONE divided by
``W H``) and the latency from the START write to the first W beat. These two
have no limit.

Accuracy
========

Accuracy is judged on what a user of the depth map can act on. The validity
mask tells the user which pixels to trust, so an invalid pixel is a known
unknown. A valid pixel with a wrong disparity is the failure that the user
cannot detect, and that is the pixel the target counts.

The block runs with every register at its reset value on the scene set of the
test plan (320 by 240, 64 levels, identity meshes). Only non-occluded pixels
count. A pixel is occluded when its match ``x - d`` falls left of column 0, or
when a surface nearer than its own covers the match in the right view. For
every non-occluded pixel with truth ``t`` in pixels:

* the pixel is *bad* when its output is valid and ``|disp / 16 - t| > 1``,
* the pixel is *invalid* when its output is 0xFFFF.

The *bad rate* and the *invalid share* are the bad and the invalid pixels as a
percentage of the non-occluded pixels, per scene and pooled over the scenes.
The *strict rate* counts the bad and the invalid pixels together. It is
reported beside the other two and has no limit.

The reference is a double-precision model of the same algorithm that takes the
rectified planes and census codes of the frame and replaces only the
arithmetic. Its weight is ``64 * 2^(-dist / 5)`` with ``dist`` the colour
distance divided by ``2^WEIGHT_SHIFT`` as a real number and no cut-off, its
parabola offset is not rounded, and its right view divides each ``H`` by the
exact ``Wt``. The uniqueness test, the margin test (on its own ``Wt``), the
left-right check and the median follow the rules above. The same counts are
taken of its output.

.. list-table:: Accuracy limits, pooled over the scenes
   :header-rows: 1

   * - Figure
     - Limit
   * - Bad rate of the block
     - 6%
   * - Bad rate of the block above that of the double model
     - 1 percentage point
   * - Invalid share of the block above that of the double model
     - 1 percentage point

The last limit keeps the quantized arithmetic from buying a low bad rate by
invalidating more pixels than the unquantized one does.

In SGM mode the same scene set is run with ``SGM_CTRL.MODE`` = 1 and every
other register at its reset value, and the bad rate of the block must be at
most 6%.

These limits hold at search offset 0. The test plan also renders the same
scenes with every disparity 128 levels larger and runs them at ``o = 128``.
Its bad rate is reported beside the limit of 6% and the double model's rate at
the same offset. Note that the two rates count different pixels, because every
pixel with ``x < t + 128`` is occluded in the shifted set (about 57% of the
pixels of the set at offset 0 remain, none left of column 128). The path costs are exact integers, so there is no double model of
SGM mode and the two limits against it apply to ASW mode only.
