=========================
Temuka-SDE integration
=========================

One instance of Temuka-SDE serves one stereo pair. It reads the pair and a
rectification mesh per camera through its own AXI4 manager port, is programmed
through its own 4 KB APB4 window, and raises one level interrupt. A chip with
four pairs (front, rear, left and right) therefore carries four independent
instances of ``tmk_top``. They share no state, no register and no port, so
everything below is said for one instance and applies to each of the four.

Sections named in quotes below are sections of the interface specification,
which holds wherever this guide is shorter.

Instance
========

``tmk_top`` takes one configuration struct and the port types as parameters.
The defaults come from ``tmk_pkg`` (``TmkDefaultCfg`` and the ``tmk_axi_*`` and
``tmk_apb_*`` structs). The shipping configuration is 1280 by 800 at 128
disparity levels, and every figure in this guide is for it. An SoC may pass its
own channel structs as long as the field names and widths are those of the
section "Ports". The RTL is listed in ``rtl/tmk.f`` for simulation and in
``syn/tmk_syn.f`` for synthesis, where ``syn/asap7/tmk_ram_sp.sv`` replaces the
behavioural RAM model with the ASAP7 macro mapping.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``Cfg``
     - ``TmkDefaultCfg``
     - Build-time configuration, one ``tmk_cfg_t`` struct
   * - ``apb_req_t``, ``apb_rsp_t``
     - ``tmk_apb_req_t``, ``tmk_apb_rsp_t``
     - APB4 request and response structs
   * - ``axi_req_t``, ``axi_rsp_t``
     - ``tmk_axi_req_t``, ``tmk_axi_rsp_t``
     - AXI4 request and response structs
   * - ``axi_ar_t``, ``axi_r_t``, ``axi_aw_t``, ``axi_w_t``, ``axi_b_t``
     - ``tmk_axi_ar_t`` and so on
     - The channel payloads inside the two AXI structs

The fields of ``TmkDefaultCfg`` that show at the ports or in the RAM list
below are these. The field widths of the unit-boundary structs in ``tmk_pkg``
are sized from the same values, and the top-level tests, synthesis and layout
use this configuration only, so an SoC should keep it. ``tmk_tcache`` stops
elaboration if ``Cfg`` gives a cache geometry other than the default, because
its stage types in ``tmk_pkg`` are sized from ``TmkDefaultCfg``.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``MaxWidth``, ``MaxHeight``, ``MaxDisp``
     - 1280, 800, 128
   * - ``CacheBytes``, ``CacheWays``, ``LineBytes``
     - 16384, 4, 64 (per camera)
   * - ``CensusRingRows``, ``AggRingRows``, ``MeshRowBuffers``
     - 8, 32, 3
   * - ``ReadIds``
     - 16
   * - ``HistoryDepth``
     - 256 (left-right delay)
   * - ``AxiAddrWidth``, ``AxiDataWidth``, ``AxiIdWidth``
     - 32, 128, 4
   * - ``ApbAddrWidth``
     - 12

.. list-table::
   :header-rows: 1

   * - Port
     - Connect to
   * - ``clk_i``
     - The block clock, 400 MHz target. The APB and AXI ports are synchronous to it.
   * - ``rst_ni``
     - The output of a reset synchronizer in the ``clk_i`` domain (asserted
       asynchronously, released on a clock edge)
   * - ``apb_req_i``, ``apb_rsp_o``
     - One 4 KB completer window of the peripheral bus
   * - ``axi_req_o``, ``axi_rsp_i``
     - One manager port of the memory interconnect
   * - ``irq_o``
     - One level-sensitive, active-high input of the interrupt controller

Clock and reset
===============

The block has one clock and one reset. It contains no clock gate, no
synchronizer and no second clock domain, so the APB and AXI ports run at
``clk_i``. Where the peripheral bus or the memory interconnect runs on another
clock, the crossing belongs to the SoC (an APB or AXI clock-domain bridge in
front of the port). The layout constraints (``syn/pnr/constraint.sdc``) time
the block at 2,500 ps and leave 20% of the period (500 ps) outside the block on
every input and output at the slow corner, and at least 2% (50 ps) for hold at
the fast corner. Both budgets are counted from the clock at the block's own
flops, so the SoC clock tree must balance the block's insertion delay with the
flops on the other side of each port. The SoC logic around each port must fit
those budgets, or the port needs a register slice.

At the throughput limit of 8.5 cycles per output pixel (section "Throughput
and latency") a 1280 by 800 frame takes 8.7 M cycles, so 30 frames per second
need at least 261 MHz, and at 400 MHz a frame takes 21.8 ms. One frame with
radial meshes and random memory latency took 8.07 cycles a pixel, which is
48.4 frames per second at 400 MHz (``make full-frame``).

``rst_ni`` is active low. Its assertion is asynchronous, and its release must
be synchronous to ``clk_i``, because the block does not synchronize it. The
layout SDC times that release (recovery and removal) with the same port budget
as a data input. While ``rst_ni`` is low every VALID and READY that the block
drives, ``pready`` and ``irq_o`` are low (section "Reset"). Note that a low
``pready`` stalls the APB transfer, so software must not access the window of
an instance held in reset, or the APB bridge needs a time-out. The first cycle
after reset may already carry an APB access and an AXI handshake.

The block forgets every transaction in flight when it is reset. A read response
to a burst issued before the reset would have no owner, and W beats owed to an
AW accepted before it could never be sent. The SoC must therefore follow one of
the two rules of section "Reset" for each instance:

1. The instance's port on the interconnect is reset together with the
   instance, so that every transaction in flight on that port is dropped, or
2. software writes ``CTRL.ABORT`` and waits for ``STATUS.IDLE`` before it
   asserts ``rst_ni``. With IDLE set nothing is outstanding on the port and no
   frame can launch.

RAM contents are not reset, and nothing in the block depends on them after
reset or at a frame launch, so no RAM needs an initialization sequence.

Resetting one instance by either rule leaves the other three running. The
top-level tests ``reset_port_mid_frame``, ``reset_port_wide_reads`` and
``reset_abort_idle_reset`` (``make test-top HARNESS_ONLY=<test>``) reset the
block in mid-frame under each rule and then check a bit-exact frame.

Ports
=====

AXI4 manager
------------

The AXI port is a full AXI4 manager with the channel structs of section
"AXI4 structs".

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Address, data, ID width
     - 32, 128 and 4 bits, no user signals
   * - Bursts
     - INCR only, 16-byte beats (``size`` = 4), every address 16-byte aligned,
       no burst across a 4 KB boundary
   * - Attributes
     - ``cache`` = 0011 (normal, non-cacheable, bufferable), ``lock``,
       ``prot``, ``qos`` and ``region`` zero
   * - Read bursts
     - 4 beats (one 64-byte tile-cache line) or up to 16 beats (mesh node rows)
   * - Read IDs
     - 0 to 15, at most one burst per ID, so at most 16 reads outstanding
   * - Read data
     - Accepted in any order across IDs and interleaved beat by beat.
       ``r_ready`` is high in every cycle out of reset.
   * - Write bursts
     - Up to 16 beats, all 16 strobes set, never across a row end of a plane
   * - Write ID
     - 0 only, so B responses return in order
   * - Writes outstanding
     - At most 8 bursts whose AW is raised but whose W beats are not all sent,
       and at most 255 bursts waiting for B (``tmk_post_write``)
   * - Write data
     - ``aw_valid`` rises only when the whole burst is buffered. W beats may
       come before, with or after their AW handshake, but never before the
       cycle in which their burst's ``aw_valid`` rises. The bursts of the
       disparity and confidence planes interleave in any order. ``b_ready`` is
       high in every cycle out of reset.
   * - Responses
     - SLVERR, DECERR and EXOKAY on any R beat or B response end the frame
       with an error cause

The port never waits on the pipeline once a burst is raised, so the
interconnect may hold AWREADY until it has seen WVALID. Reads of source rows
may touch the bytes after a row end up to the next multiple of 64, and reads
of a mesh row up to 8 bytes after its last node (section "Memory formats"), so
those bytes must be readable. Addresses wrap modulo 2^32 and the block does not
check a plane against the top of the address space, so the driver must place
every plane below it.

The average traffic follows from the memory formats. At 1280 by 800 and 30
frames per second the block writes 3 bytes per pixel (disparity and
confidence), 92 MB/s, and reads at least 2.5 bytes per pixel (left luma, left
chroma, right luma), 77 MB/s, plus the mesh and whatever the tile caches fetch
again under a distorting mesh. Four instances need at least 0.68 GB/s in total.
``REC_RD_BURSTS``, ``REC_MISS_LEFT`` and ``REC_MISS_RIGHT`` of each frame
record give the real figure for a given lens.

APB4 completer
--------------

The APB port is an APB4 completer with the structs of section "APB4
structs".

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Address
     - ``paddr[11:0]``, one 4 KB window
   * - Data
     - 32 bits, with ``pstrb[3:0]`` selecting the bytes written. The command
       bits of ``CTRL``, ``INT_STATUS`` and ``REC_ACK`` act only in a write
       with ``pstrb[0]`` set.
   * - Wait states
     - None. ``pready`` comes from a flop that is low in reset and high from
       the first clock edge after it.
   * - ``pprot``
     - Ignored
   * - Errors
     - An offset outside the register map completes with ``pslverr``, reads
       zero and writes nothing. A write to a read-only register is ignored
       without an error.

Each instance takes its own window, and ``sw/tmk_regs.h`` gives the offsets
within it.

Interrupt
---------

``irq_o`` is a level, high while any bit of ``INT_STATUS`` is set whose
``INT_ENABLE`` bit is set. It comes from a flop, so it follows a write to
either register one cycle later. The bits are DONE, ERROR and OVERRUN (section
"Command and status bits"), and software clears them by writing one. Each
instance needs its own interrupt line, configured as level-sensitive.

RAM macros
==========

Every RAM of the block is an instance of the single-port wrapper ``tmk_ram_sp``
(one access per cycle, read data after one cycle, no write mask). Its read data
holds until the next read, across writes and idle cycles. In the synthesis
build, ``syn/asap7/tmk_ram_sp.sv`` keeps a wrapper of 4,096 bits or fewer in
flops and tiles a larger one from the ASAP7 fakeram shape whose tiling takes
the least area, counting the 2 um placement halo on each side of a macro. The
fakeram macros give no guarantee on their output after a write or an idle
cycle, so that file keeps the last read word in flops. An SoC on another
process replaces the body of that one file with its own compiled SRAMs and must
keep the same read behaviour. The logical arrays below are what such a
replacement must provide.

.. list-table::
   :header-rows: 1

   * - Unit
     - Wrapper instances under ``tmk_top``
     - RAMs
     - Depth x width
     - Macro shape
     - Macros
     - Macro area, um2
   * - ``tmk_tcache`` (left)
     - ``u_tcache_left.u_data.gen_ram[0..7].u_ram``
     - 8
     - 128 x 128
     - ``fakeram7_128x64``
     - 16
     - 5,778.4
   * - ``tmk_tcache`` (right)
     - ``u_tcache_right.u_data.gen_ram[0..7].u_ram``
     - 8
     - 128 x 128
     - ``fakeram7_128x64``
     - 16
     - 5,778.4
   * - ``tmk_mesh`` (node rows, left)
     - ``u_mesh.gen_camera[0].u_camera.u_rows``
     - 1
     - 123 x 128
     - ``fakeram7_128x64``
     - 2
     - 722.3
   * - ``tmk_mesh`` (node rows, right)
     - ``u_mesh.gen_camera[1].u_camera.u_rows``
     - 1
     - 123 x 128
     - ``fakeram7_128x64``
     - 2
     - 722.3
   * - ``tmk_lbuf`` (census ring)
     - ``u_lbuf.u_census_ring.gen_bank[0..7].u_ram``
     - 8
     - 1280 x 34
     - ``fakeram7_256x34``
     - 40
     - 15,002.4
   * - ``tmk_lbuf`` (aggregation ring)
     - ``u_lbuf.u_agg_ring.gen_bank[0..31].u_ram``
     - 32
     - 1280 x 74
     - ``fakeram7_2048x39``
     - 64
     - 216,766.6
   * - ``tmk_post`` (median line)
     - ``u_post.u_median.u_line``
     - 1
     - 1280 x 40
     - ``fakeram7_128x64``
     - 10
     - 3,611.5
   * - ``tmk_post`` (left-right delay)
     - ``u_post.u_lr.u_delay.u_ram``
     - 1
     - 256 x 32
     - ``fakeram7_256x32``
     - 1
     - 351.1
   * - ``tmk_sgm`` (path vectors, paths 1 to 3)
     - ``u_sgm.gen_path[1..3].u_path.u_path_memory``
     - 3
     - 5120 x 256
     - ``fakeram7_256x256``
     - 60
     - 167,580.0
   * - ``tmk_sgm`` (path minima, paths 1 to 3)
     - ``u_sgm.gen_path[1..3].u_path.u_minimum_memory``
     - 3
     - 1280 x 8
     - ``fakeram7_256x32``
     - 15
     - 5,266.8
   * - Total
     -
     - 66
     -
     -
     - 226
     - 421,579.9

A bank of 1280 words is tiled from whole macros, so a census bank takes five
``fakeram7_256x34`` stacked in depth and an aggregation bank two
``fakeram7_2048x39`` side by side, of which it uses 1280 words. Each upper
path of ``tmk_sgm`` (``tmk_sgm_path`` with ``Path`` 1, 2 or 3) has two
wrappers. Its path memory holds two groups of 16 path costs of 8 bits in a
word, four words for each of the 1280 columns, and takes twenty
``fakeram7_256x256`` stacked in depth. Its row of column minima takes five
``fakeram7_256x32`` stacked in depth, of which it uses 8 bits a word. So every
path has 25 macros and ``tmk_sgm`` 75. No other unit instantiates a RAM
wrapper. The windows of ``tmk_vagg``, ``tmk_hagg`` and ``tmk_sel`` and the
cache tags are registers. Before SGM mode ``make elab`` listed the 151 macros
of the other units in the flattened design, and the layout rows of
``tmk_tcache_data`` (16 macros), ``tmk_post_median`` (10) and ``tmk_post_lr``
(1) and the flow's synthesis of ``tmk_lbuf`` (104) agree with the table. The
area report of ``tmk_sgm`` in ``make synth`` lists its 60 ``fakeram7_256x256``
and 15 ``fakeram7_256x32``, and the flow's synthesis of ``tmk_sgm_path1`` has
its 25.

The macro areas are the outlines of the LEF files in
``$FLOW_HOME/platforms/asap7/lef``, which is what a floorplan places. ``make
synth`` counts the Liberty areas of the same macros instead, which are 1% to 5%
smaller (415,706.3 um2 for the 226 macros of one instance, of which 170,272.8
um2 are the 75 of ``tmk_sgm``).

.. list-table::
   :header-rows: 1

   * - Macro
     - LEF outline, um
     - Area, um2
     - One instance
     - Area of one instance, um2
     - Four instances
     - Area of four instances, um2
   * - ``fakeram7_2048x39``
     - 20.330 x 166.600
     - 3,386.98
     - 64
     - 216,766.6
     - 256
     - 867,066.4
   * - ``fakeram7_256x34``
     - 8.930 x 42.000
     - 375.06
     - 40
     - 15,002.4
     - 160
     - 60,009.6
   * - ``fakeram7_128x64``
     - 16.720 x 21.600
     - 361.15
     - 46
     - 16,613.0
     - 184
     - 66,452.0
   * - ``fakeram7_256x32``
     - 8.360 x 42.000
     - 351.12
     - 16
     - 5,617.9
     - 64
     - 22,471.7
   * - ``fakeram7_256x256``
     - 33.250 x 84.000
     - 2,793.00
     - 60
     - 167,580.0
     - 240
     - 670,320.0
   * - Total
     -
     -
     - 226
     - 421,579.9
     - 904
     - 1,686,319.6

The block stores 7,695,104 bits per instance (30,780,416 bits for four), of
which 3,962,880 are the path memories and minima of ``tmk_sgm``, and the macros
hold 9,900,032 bits. The difference is tiling waste, mostly in the aggregation
ring, whose banks use 1280 of the 2048 words of their macros. A compiled SRAM
of exactly 1280 x 74 would recover it. The path memories fill their macros
exactly, and the minima use a quarter of theirs. The aggregation ring is 51% of
the macro area and the path memories of ``tmk_sgm`` are 40%, so the 64 tall
macros of the ring decide the floorplan of ``tmk_lbuf``, and the 25 macros of
each upper path that of its part.

Four instances
==============

The four instances of a surround-view chip add up as below. The traffic is the
lower bound worked out above, at 1280 by 800 and 30 frames per second.

.. list-table::
   :header-rows: 1

   * - Item
     - One instance
     - Four instances
   * - AXI4 manager ports, APB4 windows of 4 KB, interrupt lines
     - 1 each
     - 4 each
   * - Read bursts outstanding
     - at most 16
     - at most 64
   * - Write bursts waiting for B
     - at most 255
     - at most 1,020
   * - RAM bits stored
     - 7,695,104
     - 30,780,416
   * - ASAP7 macros
     - 226
     - 904
   * - Macro outline area, um2
     - 421,579.9
     - 1,686,319.6
   * - Area after synthesis with the macros, um2
     - 640,170.8
     - 2,560,683.2
   * - Average traffic
     - at least 169 MB/s
     - at least 0.68 GB/s

The area after synthesis is the Liberty area of cells and macros that ``make
synth`` reports for the whole design before buffering, in its run on 74a0292
with SGM mode. It holds no clock tree, fill or routing, and no halo around the
macros.

Layout area
-----------

The layout area of one instance is the sum of the unit and part layouts of
the README (section "Layout"), each counted as often as the RTL instantiates
it. Every flop and gate of the synthesized block lies in one of these modules,
because the tops of ``tmk_top``, ``tmk_tcache``, ``tmk_vagg``, ``tmk_hagg``,
``tmk_sgm``, ``tmk_sel`` and ``tmk_post`` only instantiate and wire. Each pass
has sixteen lanes of one module, and ``tmk_hagg`` has one total-weight lane
besides. The three upper paths of ``tmk_sgm`` are one module with a different
``Path`` each, and each is laid out and counted on its own. The right tile
cache is counted at the figures of the left one, whose sample FIFO is twice as
deep, and the confidence instance of ``tmk_post_plane`` at the area of the
disparity instance.

.. list-table::
   :header-rows: 1

   * - Unit or part
     - Layout area, um2
     - Count
     - Subtotal, um2
   * - ``tmk_regs``
     - 2,796.5
     - 1
     - 2,796.5
   * - ``tmk_top_read_skid``
     - 203.6
     - 1
     - 203.6
   * - ``tmk_rd``
     - 514
     - 1
     - 514
   * - ``tmk_mesh`` (with its 4 macros)
     - 5,531
     - 1
     - 5,531
   * - ``tmk_remap``
     - 1,715
     - 1
     - 1,715
   * - ``tmk_tcache_fifo``
     - 2,893
     - 2
     - 5,786
   * - ``tmk_tcache_tag``
     - 5,164
     - 2
     - 10,328
   * - ``tmk_tcache_miss``
     - 692.7
     - 2
     - 1,385.4
   * - ``tmk_tcache_data`` (with its 16 macros)
     - 7,541.8
     - 2
     - 15,083.6
   * - ``tmk_cwgt_census``
     - 1,278
     - 1
     - 1,278
   * - ``tmk_cwgt_vweight``
     - 5,307
     - 1
     - 5,307
   * - ``tmk_cwgt_hweight``
     - 2,905
     - 1
     - 2,905
   * - ``tmk_top_packet_skid``
     - 2,571.6
     - 1
     - 2,571.6
   * - ``tmk_vagg_issue``
     - 1,140.7
     - 1
     - 1,140.7
   * - ``tmk_vagg_lane``
     - 5,751
     - 16
     - 92,016
   * - ``tmk_vagg_out``
     - 2,020.6
     - 1
     - 2,020.6
   * - ``tmk_hagg_slot``
     - 583.4
     - 1
     - 583.4
   * - ``tmk_hagg_lane``
     - 4,019
     - 16
     - 64,304
   * - ``tmk_hagg_lane`` with one group (total weight)
     - 1,416
     - 1
     - 1,416
   * - ``tmk_hagg_out``
     - 2,605.3
     - 1
     - 2,605.3
   * - ``tmk_sel_head``
     - 470.2
     - 1
     - 470.2
   * - ``tmk_sel_tree``
     - 2,567.9
     - 1
     - 2,567.9
   * - ``tmk_sel_best``
     - 443.3
     - 1
     - 443.3
   * - ``tmk_sel_finish``
     - 1,539
     - 1
     - 1,539
   * - ``tmk_sel_norm``
     - 5,408
     - 1
     - 5,408
   * - ``tmk_sel_ring``
     - 4,545
     - 1
     - 4,545
   * - ``tmk_sel_output``
     - 686.8
     - 1
     - 686.8
   * - ``tmk_post_lr`` (with its macro)
     - 2,194
     - 1
     - 2,194
   * - ``tmk_post_median`` (with its 10 macros)
     - 4,594
     - 1
     - 4,594
   * - ``tmk_post_plane``
     - 3,339
     - 2
     - 6,678
   * - ``tmk_post_write``
     - 150
     - 1
     - 150
   * - ``tmk_sgm_in``
     - 82.3
     - 1
     - 82.3
   * - ``tmk_sgm_left``
     - 2,087
     - 1
     - 2,087
   * - ``tmk_sgm_path1`` (with its 25 macros)
     - 57,615.6, no passing layout (macro outlines only)
     - 1
     - 57,615.6
   * - ``tmk_sgm_path2`` (with its 25 macros)
     - 57,615.6, no passing layout (macro outlines only)
     - 1
     - 57,615.6
   * - ``tmk_sgm_path3`` (with its 25 macros)
     - 57,615.6, no passing layout (macro outlines only)
     - 1
     - 57,615.6
   * - ``tmk_sgm_out``
     - 2,609
     - 1
     - 2,609
   * - Sum without ``tmk_lbuf``
     -
     -
     - 426,392.0
   * - ``tmk_lbuf`` (with its 104 macros), fourth attempt, misses hold at BC
     - 240,501.5
     - 1
     - 240,501.5
   * - One instance
     -
     -
     - 666,893.5
   * - Four instances
     -
     - 4
     - 2,667,574.0

The ``tmk_lbuf`` term is the area of its fourth attempt, which routed every
net with 0 DRC violations and met setup but misses hold at the fast corner, so
the sum holds a layout that does not pass (section "Layout runs").

The three upper paths of ``tmk_sgm`` have no passing layout (section "Layout
runs"). ``make synth`` maps ``tmk_sgm`` as one part and gives no area for each
of its parts, so the row of each path holds the LEF outlines of its 25 macros
(20 x 2,793.00 + 5 x 351.12 = 57,615.6 um2), and the sum leaves out their
logic. After synthesis the logic of all of ``tmk_sgm`` takes 12,662.0 um2
(182,934.8 um2 with its 75 macros on 74a0292, less their Liberty area of
170,272.8 um2), which bounds that of the paths before layout adds its buffers
and clock tree. After the clock tree the flow reported a design area of
62,458 to 63,676 um2 for each path in the runs of "Layout runs", tap cells
included.

The whole design after ``make synth`` takes 640,170.8 um2 before buffering (on
74a0292). The outlines of the 104 macros of ``tmk_lbuf`` alone take
231,769.0 um2 and those of the 75 macros of ``tmk_sgm`` 172,846.8 um2. Like
the layout rows, every term counts logic cells and macros without fill, tap
and decap cells, so the sum is not a die area (most units were laid out at a
core utilization of 40%). It also leaves out the routing and the clock tree
between units.

Driving the block
=================

Identification
--------------

``ID`` at offset 0x000 is a read-only constant, 0x544D4B12 in this tree (1.2)
(section "Command and status bits").

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 31:8
     - BLOCK
     - 0x544D4B, the letters TMK in ASCII
   * - 7:4
     - MAJOR
     - 1
   * - 3:0
     - MINOR
     - 2

A driver reads it to check that the window holds a Temuka-SDE and which
release it is, and may do so in the first cycle after reset.
``sw/tmk_regs.h`` gives the offset, the field positions and the whole value:

.. code-block:: c

   uint32_t id = rd(TMK_ID);
   bool found = (id >> TMK_ID_BLOCK_SHIFT) == (TMK_ID_VALUE >> TMK_ID_BLOCK_SHIFT);
   uint32_t major = (id & TMK_ID_MAJOR_MASK) >> TMK_ID_MAJOR_SHIFT;
   uint32_t minor = id & TMK_ID_MINOR_MASK;

Frame sequence
--------------

Software writes the configuration registers and then ``CTRL.START``. The
start is pending until the block launches it, which happens as soon as no
frame runs and the frame record it will write is free. At launch the block
copies every configuration register into its shadow, so software may write the
next frame's configuration as soon as ``STATUS.PENDING`` has cleared, while
the frame runs. A second START while one is pending is dropped and sets
``INT_STATUS.OVERRUN`` (section "Frame sequence").

Each frame ends by writing one of two frame records (frame ``s`` writes
record ``s mod 2``) and setting its FULL bit in ``REC_ACK``, then DONE, and
ERROR if its cause is nonzero. A record holds until software writes 1 to its
FULL bit, and a frame is not launched while its record is full
(``STATUS.HOLD``). So a driver that runs frames back to back keeps one START
pending and handles each DONE like this:

.. code-block:: c

   uint32_t status = rd(TMK_INT_STATUS);
   wr(TMK_INT_STATUS, status);                    /* clear what was seen */

   uint32_t full = rd(TMK_REC_ACK);
   while (full & TMK_REC_ACK_FULL(next_record)) {
     uint32_t r = next_record;
     uint32_t seq = rd(TMK_REC_SEQ(r));
     uint32_t cause = rd(TMK_REC_CAUSE(r));
     /* read the counters the driver keeps, then free the record */
     wr(TMK_REC_ACK, TMK_REC_ACK_FULL(r));
     full &= ~TMK_REC_ACK_FULL(r);
     next_record = r ^ 1u;
   }

   if (!(rd(TMK_STATUS) & TMK_STATUS_PENDING)) {
     /* program the frame after the one now running */
     wr(TMK_CTRL, TMK_CTRL_START);
   }

The block fills the records alternately, so the driver takes them in
sequence order. ``next_record`` is 0 after reset, because ``SEQ`` resets to 0.
A driver that never acknowledges gets two frames and then a start held in
HOLD. The counters of a record are listed in section "Frame records".

Uniqueness and margin tests
---------------------------

Two tests in ``UNIQUENESS`` mark a pixel invalid when its match is ambiguous
(section "Winner and second cost"). Both compare the best cost ``C1`` with the
best cost ``C2`` of the levels at least two away from the winner.

The uniqueness test takes the ratio ``r`` in RATIO. For ``r`` from 1 to 255 a
pixel fails when ``C2`` exists and ``256 C1 >= (256 - r) C2``, and ``r = 0``
turns the test off. The comparison includes equality, so a tie between ``C1``
and ``C2`` fails at every nonzero ratio, a tie at 0 included. Inside a flat
patch wider than the 31-pixel window every cost of a pixel is 0, so such a pixel
fails whenever the test is on. With the test off its winner is disparity 0, the
lowest level of the tie.

The margin test takes the floor ``f`` in FLOOR and fails when
``512 (C2 - C1) < f Wt``, where ``Wt`` is the pixel's total weight. It asks for
a minimum gap in the weighted mean Hamming cost, in steps of 1/512 bit, and
``f = 0`` turns it off. It rejects pixels of repeated texture whose best two
costs are large and close, at a lower cost in invalid pixels than a larger
ratio.

The reset value is 0x0010, a ratio of 16 and a floor of 0, so that ties and
near ties fail and the margin test is off. It was chosen on a tuning scene set
that shares no scene with the accuracy scene set. That set is split into eight
groups of one scene of each kind, and the reset value is the setting with the
lowest invalid share whose bad rate meets the specification's 6% limit in every
group. There it gives 4.62% bad and 18.63% invalid pixels, and 5.87% bad in the
worst group (``make model-tuning``). On the accuracy scene set the block gives
5.26% bad and 21.52% invalid pixels at this value (``make test``,
``accuracy_320x240_d64``). A larger ratio or a nonzero floor marks more pixels
invalid and fewer wrong, and a smaller ratio the reverse. On the tuning set
ratio 1 at floor 0 gave 5.76% bad and 16.58% invalid, and ratio 16 at floor 12
gave 3.79% bad and 19.97% invalid. The sweeps are in the test plan, section
"Targets".
``REC_INVALID`` of each frame record counts the invalid pixels of the frame.

After an error or an abort
--------------------------

A frame that ends with a cause still writes its record and raises DONE and
ERROR, and ``REC_CAUSE`` says why (section "Frame records"). The frame ends
only once every burst it issued has completed, so nothing of it arrives later.

.. list-table::
   :header-rows: 1

   * - Cause
     - What happened
     - What software does
   * - CONFIG
     - The shadow failed a check at launch, and the frame made no memory
       access. ``REC_CFG_ERR`` names the failed checks.
     - Corrects the registers named in ``REC_CFG_ERR`` and writes START.
   * - RD_SLVERR, RD_DECERR, WR_SLVERR, WR_DECERR
     - An R beat or B response was not OKAY. The block stopped issuing,
       drained every transfer in flight and ended the frame. Its output
       planes are partly written, and only inside the planes.
     - Discards the planes. A start that was pending still launches after the
       failed frame, so a driver that wants to stop writes ABORT.
   * - ABORT
     - Software wrote ``CTRL.ABORT`` while the frame ran.
     - Waits for ``STATUS.IDLE``, then programs and starts the next frame.

``CTRL.ABORT`` cancels a pending start in every state and gives a running frame
the cause ABORT. After the last cycle for a new request that section "Errors
and abort" gives for each event, the block raises no new AR or AW, but a
request whose VALID is already up stays up until its READY, and a burst whose
AW is raised or accepted sends all its W beats. When ``STATUS.IDLE`` is set, no
read or write of the instance is outstanding and no frame will launch. This is
the state in which software may assert ``rst_ni`` under the second reset rule,
and from which the next START runs a correct frame. The tests
``regs_abort_cases`` and ``err_*`` of ``dv/tests/list`` check such a next frame
against the reference model.

After ``rst_ni`` every register holds its reset value, both records are empty
and ``SEQ`` is 0 (section "Reset values"). The driver programs the
configuration again and restarts its record index at 0.

Synthesis and layout
====================

``make synth`` maps ``tmk_top`` at the shipping configuration with the RAM
macros of the wrapper in 17 separate Yosys runs, one for ``tmk_top`` with its
skid modules and the modules that the units instantiate besides lanes, one per
distinct unit module (the two caches differ in their parameters) and one per
distinct lane module. ``tmk_sgm`` is mapped whole in one of them. The sixteen
lanes of each pass are one module, mapped once and instantiated sixteen times.
Each part netlist is buffered on its own with OpenROAD's ``repair_design``, the
buffered parts are linked under ``tmk_top``, and OpenSTA times the whole at the
slow corner against ``syn/pnr/constraint.sdc`` with no placement. The run also
lists the combinational paths from an input to an output of each unit and fails
on a chain of them through more than one unit. With SGM mode (run on 74a0292)
it gives 1,536,590 cells (631,595 distinct), 640,170.8 um2 before buffering and
+967.8 ps of worst setup and recovery slack, with no combinational path from an
input to an output through more than one unit. ``tmk_sgm`` takes 87,229 cells
and 182,934.8 um2 with its 75 macros, and its worst slack is +1,287.5 ps inside
the unit. The run on be8f5de, the RTL of release 1.0 without the mode,
gave 1,449,516 cells (544,521 distinct) and 457,219 um2.
``make synth UNIT=<module>`` does the same for one unit or part, with the
parameters of its instance in ``tmk_top`` as the layout configuration lists it
(below).

``make pnr PNR_UNIT=<module>`` takes one unit through the OpenROAD flow with
the one configuration ``syn/pnr/config.mk`` and the one SDC
``syn/pnr/constraint.sdc``, and ``tools/pnr_check.py`` then reads the flow's
reports and fails the run unless every net is routed, the router reports no
DRC violation and no setup or hold slack is negative at either corner. The
whole block, about 1.54 million cells after synthesis, is far above what one
layout run on our build machine holds (about 60,000 cells take 18 GB), so it
is laid out unit by unit, ``tmk_vagg`` and ``tmk_hagg`` by lane, and
``tmk_sel``, ``tmk_cwgt``, ``tmk_post``, ``tmk_tcache`` and ``tmk_sgm`` by
their parts, each with the parameters that its unit gives it. The
configuration names the instance of ``tmk_top`` that each run stands for and
reads the parameters of that instance from the RTL (``tools/pnr_params.py``),
and ``make pnr-params``, which ``make lint`` runs, elaborates each unit alone
with what the flow gives it and compares every parameter. The per-unit
layouts cover placement, clock tree, routing and both corners inside each
unit. Together with ``make synth`` they leave out the routing between units
and the clock tree across units. Every unit, lane and part of release 1.0
passes except ``tmk_lbuf``, which misses hold at the fast corner. Of the parts
of ``tmk_sgm`` the three upper paths have no passing layout (see `Layout
runs`_). The README gives
the figures of each run (section "Layout"), and `Layout area`_ above sums them.
An SoC flow can take the clock period and the port budgets from the SDC and
the macro list from the RAM macro tables above.

The parts of ``tmk_cwgt`` are ``tmk_cwgt_census``, ``tmk_cwgt_vweight`` and
``tmk_cwgt_hweight``. ``tmk_post`` is laid out as ``tmk_post_lr`` (which holds
``tmk_post_delay``), ``tmk_post_median``, the disparity instance of
``tmk_post_plane`` and the write manager ``tmk_post_write``, and outside these
instances it holds only wires. The confidence instance of ``tmk_post_plane``
differs only in its pixel width (``PixelBytes`` 1 against 2). The parts of the
left tile cache, the one with the deeper sample FIFO, are laid out with the
depths that it gives them (``make pnr PNR_UNIT=tmk_tcache_tag``, and likewise
``tmk_tcache_miss`` and ``tmk_tcache_data``). Their stage types default to the
ones in ``tmk_pkg`` that ``tmk_tcache`` uses, and ``tmk_tcache_fifo`` holds
its frame flush and sample FIFOs. The parts of ``tmk_vagg`` are
``tmk_vagg_issue``, the lanes and ``tmk_vagg_out``, those of ``tmk_hagg`` are
``tmk_hagg_slot``, the lanes and ``tmk_hagg_out``, and ``tmk_sel`` adds
``tmk_sel_head``, ``tmk_sel_best`` and ``tmk_sel_output`` to its older parts.
The skids and line-count strobes of ``tmk_top`` lie in ``tmk_top_read_skid``,
and its column packet skid and frame flush in ``tmk_top_packet_skid``. The
total-weight lane of ``tmk_hagg`` runs as ``make pnr
PNR_UNIT=tmk_hagg_weight_lane``, a name that the configuration maps to
``tmk_hagg_lane`` with one group. A lane of ``tmk_vagg`` takes its lane index
as an input.

``tmk_sgm`` holds only wires outside its parts, which are laid out under
these names:

.. list-table::
   :header-rows: 1

   * - ``PNR_UNIT``
     - Module
     - Contents
   * - ``tmk_sgm_in``
     - ``tmk_sgm_in``
     - Input register, cost extraction and the take of each group by all
       four paths
   * - ``tmk_sgm_left``
     - ``tmk_sgm_left``
     - Path 0, from the left neighbour
   * - ``tmk_sgm_path1``
     - ``tmk_sgm_path`` with ``Path`` 1
     - Path 1, from the upper left, with its ``tmk_sgm_prefetch`` and 25
       macros
   * - ``tmk_sgm_path2``
     - ``tmk_sgm_path`` with ``Path`` 2
     - Path 2, from above, likewise
   * - ``tmk_sgm_path3``
     - ``tmk_sgm_path`` with ``Path`` 3
     - Path 3, from the upper right, likewise
   * - ``tmk_sgm_out``
     - ``tmk_sgm_out``
     - ASW skid buffer, side fields, the sum ``S`` and the output FIFO

The configuration maps each of the three path names to ``tmk_sgm_path`` with
its ``Path``, so that the three runs keep their own folders and results.

The configuration gives every run a core utilization of 40% except five.
``tmk_lbuf`` is 98% macro area, and its die is sized to a floorplan in which
its banks are placed by hand (``syn/pnr/tmk_lbuf_macros.tcl``, see `Layout
runs`_). The column packet passes through ``tmk_top_packet_skid`` twice, 3,454
pins in all, which would not fit its die edge at 40%, so it takes 20%, as does
``tmk_sel_head`` (1,568 pins), and ``tmk_vagg_issue`` takes 30% (2,018 pins),
as does ``tmk_sgm_in`` (607 pins). ``tmk_post_write`` is so small that the
flow's floorplan rounds its core up to 53% utilization.

The three upper paths of ``tmk_sgm`` keep 40% but have settings of their
own, because their cells sit in channels among 25 macros. Their macros keep a
4 um halo instead of 2 um, because with 2 um the macro placer left channels
that the power grid could not fill (PDN-0179) or too few sites for the cells
among the macros (DPL-0036). They reserve 15% of each routing layer for global
routing (``syn/pnr/tmk_sgm_path_route.tcl``, read at the floorplan in place of
the platform's script, which reserves 25%), and global routing may end with
congestion, which leaves it to the detailed router, whose DRC count the check
still reads. The placement density stays at 0.55, because the macro placer
takes it as its target too.

Timing without placement
------------------------

The whole-design timing of ``make synth`` has no placement, so it leaves out
wire load, the routing between units and the clock tree across units. It times
setup and reset recovery at the slow corner only, with no hold check, and the
buffering of each part resizes no gate. The worst path lies inside
``tmk_vagg``, and the worst paths between units are one-cycle paths from the
shadow configuration flops of ``tmk_regs``.

The run on 74a0292 with SGM mode has the same worst paths, and the worst path
ending in ``tmk_sgm`` runs from the configuration of ``tmk_regs`` through the
ready of ``tmk_sel`` into the output FIFO count of ``tmk_sgm`` (+1,208.9 ps).
The port step lists a path once for each unit it passes, so the 2,301 paths
found before the skid buffers (be8f5de) count some paths more than once. Its
search stops at 2,000 paths for one pair of unit pins (``u_vagg`` from
``cfg_i`` to ``pkt_ready_o`` reaches it), and a chain through such a pair is
still found from the other units it passes.

Layout runs
-----------

``tmk_lbuf`` has no passing layout after five attempts (``make pnr
PNR_UNIT=tmk_lbuf`` on 6f751cb, on 39982b4, twice on 56664ba with the
floorplan of 8bcf001, and on 6882437), and its hold miss at the fast corner is
a listed issue of this release. The flow's synthesis gives
53,249 cells and its 104 macros (234,731 um2, almost all of it macro area),
and the die at 60% is 631 um square. In the first attempt the resizer buffered
long nets along routes that cross the 166 um tall macros of the aggregation
ring, and detailed placement could not move 37 of those buffers to a row within
its default reach of about 27 um. The second attempt let the legalizer move
cells up to 200 um. Its search then ran for 70 minutes without finishing and
was stopped, because the placement already missed setup.

Both attempts reached the same timing after the placement repair, −400.6 ps at
WC with estimated wires and no clock tree. The path runs from the ring's row
rotation register (``u_agg_ring.step_row_o``) through the rotation of the 31
rows read from the banks to the output port ``agg_col_o``, which it reaches at
2,400.6 ps against the 2,000 ps that the port budget of the SDC leaves. The
rotation select fans out across the whole macro array, so a register stage
after the rotation, or a floorplan that keeps the rotation next to the banks,
is needed, which is an RTL or floorplan change. ``make synth`` (on 5b34453),
which has no placement and lets the path run on into ``tmk_cwgt`` instead of
ending at a port budget, gave ``tmk_lbuf`` a worst slack of +1,539.0 ps.

For the third attempt we made both changes. Each column of ``tmk_lbuf`` now
leaves through a register after its bank selection (design document, section
"Line-buffer columns"), which adds 2,591 flops, and the flow's synthesis gives
61,369 cells and 236,110 um2. The macro placer no longer runs for this unit.
``tmk_lbuf_macros.tcl`` stands the 64 aggregation banks in eight pairs of
columns and the 40 census banks in two, each pair back to back with the right
one mirrored, so that every pin edge faces a standard-cell channel of 24 um
that runs the full height of the core. The aggregation banks sit in four tiers
of 166.6 um, with a 30 um band above and below, and the die is 630 by 752 um
(51% utilization). Nets between the banks and the rotation then run along the
channels, and the resizer put only 112 buffers into 72 nets. Placement passed
with a worst setup slack of +205.5 ps, and after the clock tree the run had
+90.2 ps of setup slack at WC and +20.0 ps of hold slack at BC, on estimated
wires (the worst setup path now runs from the configuration input into one
of the banks). Global routing finished with no overflow (7% of the
routing resources used). Detailed routing was left with 15,883 violations
after its first iteration, which took 72 minutes at 21 GB with four threads,
most of them on M2 (end-of-line keep-out, spacing and shorts between the cells
in the channels), and had 3,265 at 80% of its second iteration, after 2 hours
27 minutes in all. It was stopped there, because the routing would not have
finished in the time the run had. ``make synth`` on the registered columns
gives ``tmk_lbuf`` a worst slack of +1,506.5 ps.

The fourth attempt took up the third's run folder at its global routing and
ran the rest of the flow alone on the machine, with six threads. Detailed
routing repeated the first two iterations (15,883 violations after the first,
1,294 after the second, an hour each) and then closed quickly: 776 after the
third, 18 after the fourth and none after the seventh, 2 hours 17 minutes in
all at a peak of 20 GB. The whole flow from global routing took 9,922 s. Every
net is routed with 0 DRC violations, and the unit has 81,183 cells and its 104
macros (240,502 um2, 51.1% of the core). Setup is met with +244.4 ps at WC and
+1,038.2 ps at BC, and hold with +50.0 ps at WC, but hold misses at BC by
85.5 ps on 367 endpoints (−14,972.5 ps in total). The failing paths run from
the hold registers of the aggregation banks to the aggregation column
register, through the bank selection. The clock tree, built around the macro
columns, reaches the column register about 300 ps after the bank registers
(948 against 636 ps on the worst path at BC), and the flow repairs hold only
at the clock tree, on estimated wires with a margin of 20 ps, because the
repair after global routing is skipped for every unit (``SKIP_INCREMENTAL_REPAIR``
in ``syn/pnr/config.mk``). The routed wires took away more than that margin.

The fifth attempt (on 6882437) gave this unit alone a hold margin of 150 ps at
the clock-tree repair (``HOLD_SLACK_MARGIN`` in ``syn/pnr/config.mk``). The
repair started from 8,262 endpoints below its target, the worst at −303.2 ps,
and after 64 minutes still reported −93.0 ps (−1,645.5 ps in total) while it
went on inserting buffers without gain, on the paths from the macro read data
into the read hold registers of the aggregation banks
(``u_agg_ring.gen_bank[20].u_ram.gen_macros.hold_q``, ``syn/asap7/tmk_ram_sp.sv``).
It was stopped there. A margin alone therefore does not close this unit. What
remains untried is a clock tree or floorplan that brings the column registers'
clock to the banks', or the repair after global routing for this unit, each
followed by about four hours of routing alone on the machine.

A reduced size would not make the routing smaller. The frame width is the
only size that the configuration can shrink, because the bank counts, the
column heights and the word widths follow from ``tmk_pkg``. At a width of 256
the RAM wrapper still tiles the banks with 104 macros, and the flow's
synthesis of a scratch wrapper, which is not in the tree, gave 58,341 cells
with about 96% of the full unit's nets.

``tmk_post_median`` missed hold at BC by 7.2 ps on its first attempt and passed
on its second, with the hold margin of the clock-tree repair. The first run of
``tmk_vagg_lane``, on earlier RTL, missed hold at the clock tree (port-to-flop
paths of the right census window, with the port delays taken from the clock
port), which the SDC fixed by taking port delays from the clock at a flop of
the unit. Apart from these, ``tmk_lbuf`` and the paths of ``tmk_sgm``
(below), no unit has used an attempt that failed. ``tmk_mesh`` closes hold at the fast
corner by 2.2 ps.

SGM mode added the six parts of ``tmk_sgm``. ``tmk_sgm_left`` passed on
379369f, ``tmk_sgm_out`` on ae5ed60 and ``tmk_sgm_in`` on 74a0292, where
``tmk_regs`` with ``SGM_CTRL`` and ``tmk_vagg_issue`` and ``tmk_hagg_slot``
with the SGM weight codes also passed again. The three upper paths, about 30,000 cells each after synthesis with
their 25 macros, have no passing layout. The path RTL is the same in every
attempt below, and the settings of each are those of ``syn/pnr/config.mk`` at
its commit.

.. list-table::
   :header-rows: 1

   * - Attempt
     - Settings
     - Where it ended
   * - Path 1, first (aaf503d)
     - shared settings
     - global routing, 60 edges overflowing by one track (GRT-0116)
   * - Path 1, second (9b7ac74)
     - global routing may end with congestion
     - stopped in global routing for lack of time
   * - Paths 1, 2 and 3 (74a0292)
     - 15% reserved per layer, placement density 0.40
     - the power grid, a 1.1 um channel between macros (PDN-0179)
   * - Paths 1 and 2 (9311a10)
     - 15% reserved per layer
     - path 1 stopped in global routing, still overflowing after 13 of 30
       extra iterations; path 2 in detailed placement, 406 cells without a
       site (DPL-0036)
   * - Path 3 (e994b5c)
     - 15% reserved per layer, 4 um halo
     - global routing without overflow in 258 s (2.41 m of wire), setup
       +148.4 ps at WC and hold -68.6 ps at BC after the clock tree on
       estimated wires; detailed routing killed by the kernel's memory killer
       at 23.0 GB, 20% into its first iteration with 2,161 violations
   * - Path 2 (84e68d8)
     - 15% reserved per layer, 30% utilization
     - the power grid (PDN-0179)
   * - Paths 1 and 2 (fdc484e)
     - 15% reserved per layer, 4 um halo
     - global routing without overflow in 92 s and 207 s (1.33 and 1.32 m of
       wire), setup +615.7 ps and +604.5 ps at WC after the clock tree on
       estimated wires, hold repaired there; detailed routing of path 1, run
       alone from the saved global route with four threads, stopped at
       14.4 GB, 10% into its first iteration with 12.8 GB in use

   * - Path 1 (3b09fc8)
     - macros by hand in two back-to-back pairs of columns, 24 um channels,
       die 210 by 580 um
     - global routing without overflow in 241 s (1.32 m of wire), setup
       +476.0 ps at WC after the clock tree on estimated wires; detailed
       routing with four threads killed by the kernel's memory killer at
       16.8 GB, 60% into its first iteration, while other builds ran; rerun
       from the saved global route with two threads, first iteration complete
       after 57 minutes at a peak of 19.2 GB with 17,583 violations, stopped
       at the start of the second iteration to free the machine

In the earlier detailed routings of a path the router's memory grew by about
1 GB for each percent of the first iteration, from 2.8 GB when it began, so
one run would have taken several times the 23 GB of our build machine.

We looked at where the macro placer had put the 25 macros of path 1 (4 um
halo, on fdc484e). A 256x256 macro has 523 pins at a 0.144 um pitch on one
84 um edge, on M4. Of the 20 path macros, 14 had that edge 8 um from the body
of the next macro (twice the halo), facing 166 tracks of M5 for 523 nets,
and the other six had 24.6 to 259.6 um in front of it. Every net of that edge had to
turn in the gap, which global routing, counting capacity per tile, did not
see. We therefore placed the macros by hand, as ``tmk_lbuf`` has them
(``syn/pnr/tmk_sgm_path_macros.tcl``): four columns of five macros in two
back-to-back pairs, every pin edge facing a 24 um channel that runs the full
height of the core, and the five minimum macros in a row above. With that
floorplan the first iteration of detailed routing completes, its memory
levels off at about 19 GB, and the violations lie mostly on M2 among the
cells of the channels (5,449 end-of-line keep-out, 1,314 shorts), as in the
third attempt of ``tmk_lbuf``, which needed four more iterations and about
20 GB alone on the machine with six threads to close. The next run of a path
is therefore the whole detailed routing from the saved global route, alone on
the machine.

The search offset added ``tmk_vagg_delay``, the right-column delay of
``tmk_vagg``, with three 256x256 macros of the same pin edge as the path
macros. Its first run (on 78682b7) placed them by hand side by side, the first
two back to back, with a 24 um channel on every pin edge
(``syn/pnr/tmk_vagg_delay_macros.tcl``, die 174 by 146 um). The flow's
synthesis gave 4,261 cells, the clock tree met setup by +649.1 ps at WC on
estimated wires, and detailed routing peaked at 6.1 GB, with 1,507 violations
after its first iteration and 852 at 60% of the second, where it stood when
this tree was landed. The parts that the offset changed (``tmk_regs``,
``tmk_cwgt_hweight``, ``tmk_vagg_issue``, ``tmk_vagg_lane``,
``tmk_sel_head``, ``tmk_sel_finish``, ``tmk_sel_ring`` and ``tmk_post_lr``)
were not laid out again, so their rows in the README describe their RTL
before the offset.

The latest runs (``tmk_tcache_tag``, the tile-cache FIFOs, ``tmk_post_plane``,
both weight parts of ``tmk_cwgt``, the total-weight lane of ``tmk_hagg`` and
``tmk_vagg_lane``) took 9 to 56 minutes each, and ``tmk_cwgt_vweight`` ran
beside a CI run. The runs of the other units on the tree of the ``tmk_lbuf``
attempts took 9 to 50 minutes each, ``tmk_rd`` 540 s and ``tmk_regs`` 3,020 s
beside the CI run and the whole-design synthesis (the README's layout table
names 1afcc80 for both). Earlier runs beside other builds took 50 minutes to 2 hours 37
minutes for parts of 7,000 to 13,000 cells. The detailed routing of the earlier
``tmk_vagg_lane`` run and of an earlier ``tmk_regs`` run was stopped by the
kernel's memory killer while other jobs ran, and was rerun from the saved
global route of the same run. ``tmk_mesh`` and ``tmk_remap`` were resumed the
same way after a stop.

``tmk_sel_tree`` was laid out on f42c9d0 with the 50-bit payload that
``tmk_sel`` gives it (``PayloadWidth``, the width of its pixel struct). The
flow took 1,537 s, and ``make layout-carry-tmk_sel_tree`` finds the same
netlist on this tree. The earlier run of this part (591bf05) had a 28-bit
payload, from a width typed into the configuration by hand.

Every passing row of the README's layout table ran on an earlier tree, the
one that its RTL column names, and ``make layout-carry`` checks that the
netlist laid out then is the one this tree gives (``syn/pnr/carry.mk``). For
each row, ``make layout-carry-<unit>`` takes ``rtl``, ``syn`` and ``tools`` at
the row's commit with ``git archive`` and runs the flow's own synthesis of the unit, the
Yosys step of ``make pnr`` up to ``1_2_yosys.v``, twice: on that tree with its
own ``syn/pnr/config.mk`` and on this tree. It fails if the SDC differs, and it
compares the two netlists with their attributes and comments removed. Where
they differ, ``syn/pnr/carry.tcl`` proves them equivalent in Yosys. It reads
both netlists with the cell functions of the slow-corner ASAP7 libraries,
turns every macro into a cut point (its outputs become shared inputs and its
inputs compared outputs), pairs the nets of the same name, merges the gates
that match on both sides and proves every pair equal, first over its cone and
then by induction. A pair of unrelated nets can only make the proof fail. The
proof failed, as it should, on three altered copies in runs that no make
target repeats: the netlist of ``tmk_cwgt_census`` with two ``cfg_i`` bits
swapped, ``tmk_tcache_miss`` with one adder made a subtractor, and
``tmk_tcache_data`` with the address of one macro rotated by a bit. The
targets need the repository's history, so they run outside CI, and a change
to a row's unit or its submodules needs the row's target again. The figures
below come from one run of each target on the tree of release 1.0, two at a
time beside a layout and other builds.

.. list-table::
   :header-rows: 1

   * - Row
     - Layout commit
     - Outcome
     - Run time (s)
   * - ``tmk_regs``
     - 1afcc80
     - identical
     - 91
   * - ``tmk_rd``
     - 1afcc80
     - identical
     - 22
   * - ``tmk_mesh``
     - 591bf05
     - equivalent, ``cfg_i`` mapped
     - 799
   * - ``tmk_remap``
     - 591bf05
     - equivalent, ``cfg_i`` mapped
     - 349
   * - ``tmk_tcache_tag``
     - e58f2aa
     - identical
     - 2,028
   * - ``tmk_tcache_data``
     - be8f5de
     - identical
     - 24
   * - ``tmk_tcache_miss``
     - be8f5de
     - identical
     - 24
   * - ``tmk_cwgt_census``
     - 591bf05
     - equivalent, ``cfg_i`` mapped
     - 126
   * - ``tmk_cwgt_vweight``
     - b1975c0
     - identical
     - 219
   * - ``tmk_cwgt_hweight``
     - b1975c0
     - identical
     - 207
   * - ``tmk_vagg_lane``
     - b1975c0
     - identical
     - 533
   * - ``tmk_hagg_lane``
     - 591bf05
     - identical
     - 207
   * - ``tmk_hagg_weight_lane``
     - b1975c0
     - identical
     - 194
   * - ``tmk_post_lr``
     - 5fb8fbc
     - identical
     - 212
   * - ``tmk_post_median``
     - 85e7a84
     - identical
     - 61
   * - ``tmk_post_plane``
     - 1ad3c99
     - identical
     - 137
   * - ``tmk_post_write``
     - ea7328a
     - identical
     - 21
   * - ``tmk_sel_norm``
     - 591bf05
     - identical
     - 595
   * - ``tmk_sel_ring``
     - 591bf05
     - identical
     - 266
   * - ``tmk_sel_finish``
     - 1afcc80
     - identical
     - 99

Seventeen rows give identical netlists, so their layouts are layouts of the
netlists of release 1.0. ``tmk_mesh``, ``tmk_remap`` and ``tmk_cwgt_census``
were laid out before the frame configuration gained FLOOR of ``UNIQUENESS``
(``margin_floor`` of ``tmk_frame_cfg_t``). The field widens ``cfg_i`` by 8 bits
and moves every field above it, so bit 13 of the older port is bit 21 of the
release's, and their netlists differ in those port bits only. The equivalence
run finds the position of the field from the package, connects the older bits
to the new port field by field and proves the netlists equivalent. The
tile-cache parts ``tmk_tcache_data`` and ``tmk_tcache_miss`` were first laid
out under layout wrappers that are now gone, and the flow maps their logic to
other gates on the release's tree, so both were laid out again on be8f5de,
whose RTL is the release's. The rows of ``tmk_regs``, ``tmk_tcache_data`` and
``tmk_tcache_miss`` come from runs on the tree of the release, after the
register names of ``tmk_regs`` had changed. The rows of ``tmk_tcache_fifo``,
``tmk_top_packet_skid`` and the other new modules ran on the release's RTL and
needed no carry.

SGM mode came after these runs. Besides the three units that it changed, it
added ``sgm_enable``, ``sgm_p1`` and ``sgm_p2`` at the low end of
``tmk_frame_cfg_t``, so on this tree every older field of ``cfg_i`` sits
15 bits higher than at any row's commit, in the same way as FLOOR moved the
fields above it. The table above therefore holds for the tree of release 1.0.

The runs cover synthesis and the SDC only. The layout settings of
``syn/pnr/config.mk`` are those of each row's own commit, and one of them has
changed since some rows ran. Since 85e7a84 the configuration keeps 20 ps of
hold margin at the clock-tree repair (``HOLD_SLACK_MARGIN``), because the
flow's repair after global routing is skipped and the routed wires took the
first ``tmk_post_median`` run 7.2 ps below 0 at BC (a flop into the write data
of a 128x64 macro, whose clock arrives 45 ps after the flop's). Rows from
before that commit met hold without the margin.

Every run skips the flow's incremental repair after global routing
(``SKIP_INCREMENTAL_REPAIR``), which avoids a failure of this flow version in
detailed routing (DRT-9419) after a far-missed clock. Timing after global
routing is therefore not repaired again. The layout of each part times it from
its ports with the shared port budget, so a combinational path that crosses
from one part of a unit to another (for example from ``axi_aw_ready_i`` through
``tmk_post_write`` to the packers) is timed end to end only by ``make synth``.
