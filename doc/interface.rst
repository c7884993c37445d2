Forestay-FRC interface specification
====================================

Forestay-FRC converts 24 to 60 Hz input frames in DRAM into a 120 Hz output stream of
3840x2160 10-bit RGB pixels. Software writes each decoded frame to DRAM and posts a
descriptor through the AXI4-Lite port. The block reads every new frame once to build a
half-resolution luma plane and its statistics, estimates block motion between consecutive
frames, and builds every output frame from the two input frames around its output time.
All DRAM traffic goes through one AXI4 master. Output leaves on an AXI4-Stream at four
pixels per clock.

This document gives everything that can be seen at the ports and registers, and the
algorithms at bit-exact level, so that a reference model can be written from it alone.
Every decision depends on posted data and committed registers only, never on memory latency
or stalls, with the exceptions named in `Timing-dependent outcomes`_.

.. contents::
   :local:
   :depth: 1

Ports
-----

The block has one clock and one synchronous active-low reset. All ports are sampled on the
rising edge of ``i_clk``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_clk``
     - in
     - 1
     - Clock, 400 MHz nominal
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_test_mode``
     - in
     - 1
     - Forces every internal clock gate open
   * - ``i_csr_aw*``, ``i_csr_w*``, ``o_csr_b*``, ``i_csr_ar*``, ``o_csr_r*``
     - 
     - 
     - AXI4-Lite slave, 12-bit address, 32-bit data. ``awprot``, ``arprot`` are ignored.
   * - ``o_irq``
     - out
     - 1
     - Interrupt, level, active high
   * - ``o_mem_ar*``, ``i_mem_r*``
     - 
     - 
     - AXI4 master read channels, 32-bit address, 256-bit data, 3-bit ID
   * - ``o_mem_aw*``, ``o_mem_w*``, ``i_mem_b*``
     - 
     - 
     - AXI4 master write channels
   * - ``o_vid_tvalid``, ``i_vid_tready``, ``o_vid_tdata``, ``o_vid_tuser``, ``o_vid_tlast``
     - 
     - 1, 1, 128, 1, 1
     - AXI4-Stream video output

Every read is one 64-byte burst (``arlen`` 1, ``arsize`` 5, INCR) at a 64-byte aligned
address, and every write is one full 64-byte burst with all strobes set, ``awid`` 0. The
master holds ``rready`` and ``bready`` high outside reset. Read IDs are assigned to clients
as follows.

.. list-table::
   :header-rows: 1

   * - ID
     - Client
     - Outstanding reads
   * - 0 to 3
     - Tile cache, four reads per tile miss
     - up to 16 each
   * - 4
     - Decimator, new frame
     - up to 32
   * - 5
     - Decimator, previous luma plane
     - up to 4
   * - 6
     - Search-window buffer
     - up to 8
   * - 7
     - Field, statistics and static-map reads
     - up to 4

No more than 64 reads and 8 writes are outstanding in total. Responses of one ID are
returned in order; responses of different IDs may interleave at beat level.

Output stream
~~~~~~~~~~~~~

Each beat carries four pixels, leftmost first: pixel *k* of the beat is in
``tdata[30k+29:30k]`` with B in the low ten bits, G in the middle ten and R in the high ten.
``tdata[127:120]`` is zero. ``tuser`` is set on the first beat of every frame and ``tlast``
on the last beat of every line. Every output frame carries exactly width × height pixels in
raster order, whatever the stalls and errors. The sink may hold ``tready`` low for any
time; data is never lost or repeated.

Build options
-------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Minimal
     - Effect when 0
   * - ``CADENCE_EN``
     - 1
     - 0
     - No film cadence detection or lock. ``CADENCE_CTRL`` reads 0 and writes are ignored.
   * - ``BIDIR_EN``
     - 1
     - 0
     - Forward field only, no consistency check, every block class is normal.
   * - ``CMF_EN``
     - 1
     - 0
     - The cascaded median mode acts as the dynamic median mode.
   * - ``MAX_WIDTH``, ``MAX_HEIGHT``
     - 3840, 2160
     - 3840, 2160
     - Largest frame accepted. RAMs are sized from these, so a reduced build for layout
       sets them lower.

Reset
-----

While ``i_rst_n`` is low every ready and valid output is low, no transfer is accepted on any
port, and ``o_irq`` is low. Reset returns every register to its reset value, empties the
descriptor queue, frees every slot and clears the output timeline, so the next posted frame
is handled as the first frame. Reads that were outstanding at reset are never consumed, so
the interconnect and memory must be reset together with the block. The first cycle after
``i_rst_n`` rises accepts AXI4-Lite transfers normally.

Registers
---------

All registers are 32 bits wide at 32-bit aligned offsets. Byte strobes are honoured only as
whole-register writes: a write with any strobe clear is ignored and answered OKAY. Bits not
listed read as zero and ignore writes. An access to an offset not in the table is answered
with SLVERR, and a write there changes nothing. A read of a write-only register returns zero.

Address bits 1:0 are ignored. A write takes effect when both its AW and W transfers have
arrived, and its B response follows two cycles after the later of them. R follows two cycles
after AR. A write with a strobe clear to ``DESC_POST`` does not post.

Access types are RO (read only), RW, W1C (write one to clear) and WO (write only). The
*Group* column says when a written value takes effect:

* **now**: from the cycle after the write.
* **frame**: a frame setting. It is copied into the descriptor when the descriptor is
  posted, so each frame carries its own value, and a pair uses the copy of its newer frame.
* **output**: an output setting. It is committed at each output frame start and used for
  that whole output frame.

.. list-table::
   :header-rows: 1
   :widths: 8 18 10 8 12 44

   * - Offset
     - Name
     - Access
     - Group
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     -
     - 0x46535401
     - Block identifier and version
   * - 0x004
     - ``BUILD``
     - RO
     -
     - build
     - [0] CADENCE_EN, [1] BIDIR_EN, [2] CMF_EN, [15:8] MAX_WIDTH/16, [27:16] MAX_HEIGHT
   * - 0x008
     - ``CTRL``
     - RW
     - now
     - 0
     - [0] ENABLE. [1] CNT_CLEAR: writing 1 clears every counter at 0x140 to 0x164; reads 0.
   * - 0x00C
     - ``STATUS``
     - RO
     -
     - 0x50
     - [2:0] queue level, [3] started, [6:4] free slots, [15:8] unretired descriptors,
       [16] ingest offered or running, [17] estimation offered or running, [18] output
       frames started and not yet done
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     -
     - 0
     - [0] OUT_FRAME, [1] RETIRE, [2] ERROR, [3] DISCONT, [4] SCENE_CUT, [5] CADENCE
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - now
     - 0
     - One enable per ``IRQ_STATUS`` bit
   * - 0x018
     - ``ERR_STATUS``
     - W1C
     -
     - 0
     - [0] QUEUE_FULL, [1] MISALIGNED, [2] UNDERSIZED, [3] BAD_SIZE, [4] PTS, [5] TILE_READ,
       [6] INGEST, [7] EST
   * - 0x01C
     - ``ERR_FIRST``
     - RO
     -
     - 0
     - [3:0] cause (bit number in ``ERR_STATUS``), [6:4] AXI ID, [7] write, [31] valid
   * - 0x020
     - ``ERR_ADDR``
     - RO
     -
     - 0
     - Address of the first error (see `Errors`_)
   * - 0x024
     - ``WS_BASE``
     - RW
     - now
     - 0
     - [31:12] workspace base, 4 KB aligned. Change only while ``CTRL.ENABLE`` is 0 and
       ``STATUS`` shows nothing busy.
   * - 0x040
     - ``DESC_BASE``
     - RW
     -
     - 0
     - [31:0] frame buffer base address
   * - 0x044
     - ``DESC_STRIDE``
     - RW
     -
     - 0
     - [23:0] row stride in bytes
   * - 0x048
     - ``DESC_PTS_LO``
     - RW
     -
     - 0
     - PTS bits [31:0]
   * - 0x04C
     - ``DESC_PTS_HI``
     - RW
     -
     - 0
     - [0] PTS bit 32
   * - 0x050
     - ``DESC_POST``
     - WO
     -
     -
     - Any write posts the descriptor (data ignored)
   * - 0x054
     - ``QUEUE_STATUS``
     - RO
     -
     - 0
     - [2:0] queue level, [31:16] sequence number the next accepted post will get
   * - 0x058
     - ``RETIRE_COUNT``
     - RO
     -
     - 0
     - Descriptors retired since reset, wrapping at 2\ :sup:`32`
   * - 0x080
     - ``FRAME_SIZE``
     - RW
     - frame
     - 3840, 2160
     - [11:0] width, [27:16] height
   * - 0x084
     - ``IN_PERIOD``
     - RW
     - frame
     - 1500
     - [19:0] nominal input period in 90 kHz ticks
   * - 0x088
     - ``SEARCH_RANGE``
     - RW
     - frame
     - 96, 48
     - [6:0] horizontal range, [21:16] vertical range, in full-resolution pixels.
       Values above 96 and 48 act as 96 and 48.
   * - 0x08C
     - ``ME_THRESH``
     - RW
     - frame
     - 512
     - [15:0] early-termination threshold τ
   * - 0x090
     - ``STATIC_THRESH``
     - RW
     - frame
     - 64
     - [13:0] largest block SAD of a static block
   * - 0x094
     - ``SCENE_THRESH``
     - RW
     - frame
     - 128
     - [8:0] scene-cut threshold in 1/256 of the plane's pixel count
   * - 0x098
     - ``CADENCE_CTRL``
     - RW
     - frame
     - 1, 10, 16
     - [0] enable, [15:8] lock run, [23:16] repeat threshold in 1/16 luma level per pixel
   * - 0x09C
     - ``PTS_GAP``
     - RW
     - frame
     - 90000
     - [31:0] largest PTS step accepted as continuous, in ticks; 0 turns the rule off
   * - 0x0C0
     - ``OUT_PERIOD``
     - RW
     - output
     - 750 << 16
     - [31:0] output period in ticks, 16-bit fraction
   * - 0x0C4
     - ``MODE_CTRL``
     - RW
     - output
     - 0, 128
     - [2:0] mode policy, [15:8] confidence threshold
   * - 0x0C8
     - ``FALLBACK_CTRL``
     - RW
     - output
     - 1, 32, 64, 160
     - [0] enable, [15:8] fade step, [23:16] low confidence, [31:24] high confidence
   * - 0x0CC
     - ``POWER_CTRL``
     - RW
     - output
     - 0x3
     - [0] clock gating, [1] skip static blocks, [2] skip repeats
   * - 0x100
     - ``OUT_COUNT``
     - RO
     -
     - 0
     - Output frames started since reset. A read also loads the four registers below with the
       record of the newest output frame.
   * - 0x104
     - ``OUT_SEQ``
     - RO
     -
     - 0
     - [15:0] sequence number of A, [31:16] of B
   * - 0x108
     - ``OUT_PHASE``
     - RO
     -
     - 0
     - [15:0] phase α
   * - 0x10C
     - ``OUT_FLAGS``
     - RO
     -
     - 0
     - See `Output frame record`_
   * - 0x110
     - ``OUT_SIZE``
     - RO
     -
     - 0
     - [11:0] width, [27:16] height
   * - 0x140
     - ``CYCLE_COUNT``
     - RO
     -
     - 0
     - Clock cycles since reset or the last clear
   * - 0x144
     - ``SAD_EN_COUNT``
     - RO
     -
     - 0
     - Cycles with the SAD array clock enabled
   * - 0x148
     - ``INTERP_EN_COUNT``
     - RO
     -
     - 0
     - Cycles with the interpolator datapath clock enabled
   * - 0x14C
     - ``RD_BYTES_TILE``
     - RO
     -
     - 0
     - Read bytes delivered on IDs 0 to 3
   * - 0x150
     - ``RD_BYTES_INGEST``
     - RO
     -
     - 0
     - Read bytes on ID 4
   * - 0x154
     - ``RD_BYTES_PREV``
     - RO
     -
     - 0
     - Read bytes on ID 5
   * - 0x158
     - ``RD_BYTES_SWIN``
     - RO
     -
     - 0
     - Read bytes on ID 6
   * - 0x15C
     - ``RD_BYTES_FIELD``
     - RO
     -
     - 0
     - Read bytes on ID 7
   * - 0x160
     - ``WR_BYTES``
     - RO
     -
     - 0
     - Write bytes accepted
   * - 0x164
     - ``RD_BYTES_PLAN``
     - RO
     -
     - 0
     - Read bytes on ID 7 for the planner. ``RD_BYTES_FIELD`` counts the estimator's alone.
   * - 0x180
     - ``FRAME_STAT``
     - RO
     -
     - 0
     - Newest ingested frame: [3:0] frame record flags, [31:16] sequence number
   * - 0x184
     - ``FRAME_SAD``
     - RO
     -
     - 0
     - Newest ingested frame's frame SAD

Counters are 32 bits and wrap. Every read counter counts 32 bytes per data beat delivered,
whether or not the beat carried an error. ``CNT_CLEAR`` clears every counter in the cycle after the
write, and increments in the write's cycle and in that cycle are lost.

``o_irq`` is high while any bit is set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``. It is
registered, so it follows a change of either register by one cycle and an event by two.

A read of ``OUT_COUNT`` copies the record that was latched before the read's cycle, so a read
in the cycle of an output frame start returns the previous count with the previous record.
Without ``CADENCE_EN``, ``CADENCE_CTRL`` reads 0 and descriptors carry 0 in its fields.

Mode policy
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Value
     - Policy
   * - 0
     - Automatic choice per block (see `Mode choice`_)
   * - 1
     - Motion-compensated average for every block
   * - 2, 3, 4, 5
     - Static median, dynamic median, cascaded median, soft switching for every block,
       subject to the ±2-row bound
   * - 6
     - Linear blend: every vector is taken as zero and every block uses mode 1
   * - 7
     - Repeat: every output frame is a copy of the nearer input frame

Descriptors
-----------

Software writes ``DESC_BASE``, ``DESC_STRIDE``, ``DESC_PTS_LO`` and ``DESC_PTS_HI`` and then
writes ``DESC_POST``. The post takes the four descriptor registers and every frame setting as
they are after all earlier writes, and either pushes them into the four-deep queue or rejects
the post. An accepted post is answered OKAY and gets the next sequence number, which starts at
0 after reset and wraps at 2\ :sup:`16`. A rejected post is answered SLVERR, consumes no
sequence number, sets its cause in ``ERR_STATUS`` and raises ``IRQ_STATUS.ERROR``.

.. list-table::
   :header-rows: 1

   * - Cause
     - Rejected when
   * - QUEUE_FULL
     - the queue holds four descriptors
   * - MISALIGNED
     - ``DESC_BASE`` or ``DESC_STRIDE`` is not a multiple of 64
   * - UNDERSIZED
     - ``DESC_STRIDE`` is less than width × 4
   * - BAD_SIZE
     - width is not a multiple of 16 or outside 64 to ``MAX_WIDTH``, or height is not a
       multiple of 4 or outside 64 to ``MAX_HEIGHT``

A post that meets several causes sets each of their bits. The queue level seen by a post is
the level at the start of its cycle, so a post to a full queue in the cycle that the
scheduler takes an entry is still rejected. The scheduler takes descriptors in posting order
while ``CTRL.ENABLE`` is 1 and a workspace slot is free. With ``CTRL.ENABLE`` at 0 the queue
keeps its entries, and no output frame starts.

Retiring
~~~~~~~~

A descriptor retires once its buffer will not be read again. Descriptors retire in posting
order. Each retire increments ``RETIRE_COUNT`` and sets ``IRQ_STATUS.RETIRE``, so the
buffer of the frame with sequence number *s* is free once ``RETIRE_COUNT`` has passed *s*.
Frame *i* retires when all of these hold:

* its ingest is done,
* a later frame has become A (see `Scheduling`_),
* every output frame that uses it as A or B has finished reading it,
* every earlier frame has retired.

Frames in the queue, in a slot, or merged as cadence repeats are unretired. Without cadence
lock at most 9 descriptors are unretired (4 queued and 5 in slots). With ``CADENCE_EN`` and a
locked cadence, merged repeats add up to 10 more, so software must budget for 19.

Workspace
---------

The workspace is a DRAM area of five slots at ``WS_BASE``. Slot *k* starts at
``WS_BASE + k × 0x280000``. The scheduler gives each frame a slot from a free list when it
takes the descriptor, lowest free slot number first, and frees the slot when the frame has
retired, the next frame's ingest is done, and the estimation of the pair that starts with it
has finished or will not run. Slots are freed in posting order, except that a merged cadence
repeat frees its slot as `Film cadence`_ says. The layout inside a slot does not depend
on the frame size.

.. list-table::
   :header-rows: 1

   * - Offset
     - Contents
     - Row pitch
   * - 0x000000
     - Luma plane, (width/2) × (height/2) bytes
     - width/2 rounded up to 64
   * - 0x200000
     - Block statistics, 2 bytes per block
     - 2 × width/16 rounded up to 64
   * - 0x220000
     - Static-block map, 1 bit per block
     - 64
   * - 0x224000
     - Frame record, 128 bytes
     -
   * - 0x228000
     - Forward field of the pair that ends with this frame, 4 bytes per block
     - 4 × width/16 rounded up to 64
   * - 0x248000
     - Backward field of the same pair
     - as above
   * - 0x268000
     - Pair record, 64 bytes
     -

Blocks are 16 × 16 full-resolution pixels. A frame has width/16 block columns and
ceil(height/16) block rows; the last row is partial when the height is not a multiple of 16.
Padding bytes at the end of every row are written as zero.

Input frame
~~~~~~~~~~~

Pixel (x, y) of a frame is the 32-bit little-endian word at ``base + y × stride + 4x`` with B
in bits 9:0, G in bits 19:10 and R in bits 29:20. Bits 31:30 are ignored. The block never
reads a byte at or beyond ``base + y × stride + 4 × width`` of any row.

Luma plane
~~~~~~~~~~

Byte (u, v) of the plane is at ``slot + v × pitch + u``, for u below width/2 and v below
height/2. See `Luma and decimation`_.

Block statistics and static map
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block statistics are 16-bit little-endian words, block (bx, by) at
``slot + 0x200000 + by × pitch + 2 × bx``. Bits 13:0 hold the block SAD and bit 15 is set
for a static block. The static map has one 64-byte row per block row, and block bx is bit
bx mod 8 of byte bx / 8.

Frame record
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bytes
     - Contents
   * - 0 to 3
     - Flags: [0] bad, [1] previous valid, [2] scene cut, [3] repeat
   * - 4 to 7
     - Frame SAD
   * - 8 to 11
     - Number of static blocks
   * - 12 to 15
     - Histogram difference D
   * - 16 to 63
     - Zero
   * - 64 to 127
     - Histogram, 16 bins of 32 bits, bin 0 first

All words are little-endian.

Field records
~~~~~~~~~~~~~

Each block of a field has a 32-bit little-endian record at
``slot + 0x228000 + by × pitch + 4 × bx`` (forward) or at 0x248000 (backward): [7:0]
horizontal vector, [15:8] vertical vector, both two's complement in full-resolution pixels,
[17:16] class (0 normal, 1 covered, 2 uncovered, 3 unreliable), [18] static (the block is
static in B's block statistics), [23:19] zero, [31:24] confidence. The pair record holds [0] bad, [1] field valid, in bytes 4 to 7 the number of
unreliable blocks and in bytes 8 to 11 the sum of the forward confidences (see
`Vector post-processing`_).

Scheduling
----------

Timestamps
~~~~~~~~~~

A PTS is 33 bits in 90 kHz ticks and wraps at 2\ :sup:`33`. Every difference of timestamps is
taken modulo 2\ :sup:`33` and read as a signed 33-bit number. The scheduler gives each frame,
in posting order, a used timestamp *p*:

* The first frame after reset takes its own PTS, and the offset *o* is 0.
* Each later frame takes *q* = PTS + *o* and *d* = *q* − *p*\ :sub:`prev`.

  - If *d* ≤ 0, the PTS error bit is set and *p* = *p*\ :sub:`prev` + ``IN_PERIOD``.
  - If ``PTS_GAP`` is not 0 and *d* > ``PTS_GAP``, this is a discontinuity:
    ``IRQ_STATUS.DISCONT`` is set and *p* = *p*\ :sub:`prev` + ``IN_PERIOD``.
  - Otherwise *p* = *q*.

  In the first two cases *o* becomes *p* − PTS, so later frames keep their spacing.

``IN_PERIOD`` and ``PTS_GAP`` are the frame's own settings. A seek therefore costs one input
period on the output timeline, not the length of the jump.

Output timeline
~~~~~~~~~~~~~~~

The output time *t* has a 33-bit integer part and a 16-bit fraction. Comparisons with a
timestamp are made on the difference modulo 2\ :sup:`49`, read as signed. The scheduler keeps
the index *a* of the current frame A; B is frame *a* + 1. Two terms describe progress:

* *ingested(i)*: frame *i* has been taken from the queue and its ingest is done.
* *pair_ready(a)*: *ingested(a* + 1\ *)*, frames *a* and *a* + 1 have the same size, and the
  estimation of the pair is done.

An output frame starts when ``CTRL.ENABLE`` is 1, frame 0 has been ingested and the
interpolation path can take a new frame. At each start the output settings are committed,
the output frame counter increments and the record below is written.

The first output frame takes *a* = 0 and *t* = *p*\ :sub:`0`, and shows frame 0 alone.

Every later output frame takes *t'* = *t* + ``OUT_PERIOD``, with the period committed at its
own start, and then:

1. If *ingested(a* + 1\ *)* and *t'* ≥ *p*\ :sub:`a+1`, it advances: *a* becomes *a* + 1.
   It advances at most once per output frame, so no frame is ever skipped.
2. If *pair_ready(a)* and *t'* < *p*\ :sub:`a+1`, it shows the pair (A, B) at phase
   α = floor((*t'* − *p*\ :sub:`a`) × 2\ :sup:`16` / (*p*\ :sub:`a+1` − *p*\ :sub:`a`))
   and sets *t* = *t'*.
3. Otherwise, if *ingested(a* + 1\ *)* and the two frames differ in size, it shows A alone and
   sets *t* = *t'*. The older frame is repeated while time runs on to the first new-size frame.
4. Otherwise it shows A alone and holds the timeline at *t* = *p*\ :sub:`a`.

Rule 4 covers a late frame, a pause and the first frame. A late B repeats A at its own time
rather than an interpolated picture, and the timeline slips by one output period for each
repeat. When playback pauses after frame N, frame N is shown, and N − 1 retires. The
denominator of α is always at least 1, and α is always below 2\ :sup:`16`. A frame that
is shown alone is an exact copy of A, with B taken as A and α as 0.

Because *ingested* and *pair_ready* depend on memory timing, the record reports both, and a
model replays the scheduler exactly from them (see `Timing-dependent outcomes`_).

Output frame record
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - ``OUT_FLAGS`` bit
     - Name
     - Meaning
   * - 0
     - LONE
     - A is shown alone (rules 3 and 4, and the first frame)
   * - 1
     - HOLD
     - The timeline was held (rule 4, and the first frame)
   * - 2
     - NO_FIELD
     - Zero vectors are used: LONE, no field set for the pair, or BAD
   * - 3
     - BAD
     - A is bad, or for a pair B is bad or its estimation had an error
   * - 4
     - SIZE_BOUNDARY
     - Rule 3 applied
   * - 5
     - ADVANCE
     - Step 1 advanced
   * - 6
     - NEXT_INGESTED
     - *ingested(a* + 1\ *)* after step 1
   * - 7
     - PAIR_READY
     - *pair_ready(a)* after step 1
   * - 8
     - CUT
     - Rule 1 of the fallback applied (see `Fallback`_)
   * - 24:16
     - FADE
     - Fade level F used by the frame, 0 to 256

For a LONE frame ``OUT_SEQ`` gives A's sequence number in both halves and ``OUT_PHASE`` is 0.
The first output frame has ADVANCE clear and reports NEXT_INGESTED and PAIR_READY for frames 0
and 1 as they were at its start.
``OUT_SIZE`` is A's size. ``IRQ_STATUS.OUT_FRAME`` is set at every start.

Stages and slots
~~~~~~~~~~~~~~~~

Frames are ingested one at a time in posting order, each as soon as it has a slot and the
previous ingest is done. The pair (*i* − 1, *i*) is estimated once frame *i* is ingested,
when both frames have the same size, and after the pair before it. A frame whose previous
frame has another size, or is the first frame, is ingested without previous-frame statistics
and starts a new vector history. The estimation of a pair is done once its pair record has
been written, and the pair then has a field set (see `Motion estimation`_).

Film cadence
~~~~~~~~~~~~

With ``CADENCE_EN``, a frame that the cadence detector marks as a repeat while the cadence
is locked is merged into its original. It is ingested for statistics, is never A or B, and
its slot is freed once the next frame's ingest has read its luma plane. It still retires in
posting order. While locked, each original frame's used timestamp is the previous original's
plus the film period (2.5 × ``IN_PERIOD`` for 3:2, 2 × ``IN_PERIOD`` for 2:2), so 3:2 film is
shown at phases k/5 and 2:2 at phases k/2. The detector and its lock are specified with
their unit and are not built yet.

Errors
------

No error stops the output, and every output frame keeps its size and order. Each error sets
its bit in ``ERR_STATUS`` and ``IRQ_STATUS.ERROR``. The first error after ``ERR_STATUS`` was
all zero is captured in ``ERR_FIRST`` and ``ERR_ADDR``; when several causes arise in one cycle
the lowest cause number is captured. ``ERR_FIRST.valid`` reads 1 exactly while ``ERR_STATUS``
is not zero; when it clears, the other fields of ``ERR_FIRST`` and ``ERR_ADDR`` keep their
values until the next capture. An error in the cycle in which a W1C clears the last set bit
is captured as a new first error. For causes other than bus errors the ID and write fields
are 0.

.. list-table::
   :header-rows: 1

   * - Event
     - Response
     - ``ERR_ADDR``
   * - Post to a full queue, misaligned, undersized or bad size
     - SLVERR on the post, descriptor dropped
     - ``DESC_BASE``
   * - PTS not increasing
     - Frame used with the previous PTS plus ``IN_PERIOD``
     - 0
   * - SLVERR or DECERR on a tile read
     - The tile's pixels read as zero, see `Tile cache`_
     - address of the 64-byte read
   * - SLVERR or DECERR on an ingest or previous-luma read, or on a luma-plane,
       statistics or frame-record write
     - The beat's data is taken as zero and the frame is marked bad
     - bus address
   * - SLVERR or DECERR on an estimator read (search window on ID 6, statistics and temporal
       rows on ID 7), or on a field write
     - The pair being estimated is marked bad
     - bus address
   * - SLVERR or DECERR on a planner field read (ID 7)
     - The planner reads a pair's field once for errors before it plans from it, and a failed
       read gives that output frame zero vectors. The pair itself is not marked bad
     - bus address

A bad frame is still ingested and used. Both pairs that include it are shown with zero vectors
and the BAD flag. Statistics that involve it do not update the scene-cut or cadence state.
For a bus error ``ERR_FIRST`` also holds the AXI ID and whether it was a write; writes report
ID 0.

Timing-dependent outcomes
-------------------------

Two kinds of outcome depend on memory timing. The C model takes them from the ports.

* Whether a frame is ingested, and a pair ready, at an output frame start. The record flags
  ADVANCE, NEXT_INGESTED and PAIR_READY give them.
* Which pixels a one-time read error reaches. After a read that failed only once, the
  affected pixels of that output frame are undefined while its size and order still hold.
  A failure that repeats on every read of an address gives the same zeros every time and is
  bit-exact.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - Post in the cycle the scheduler takes from a full queue
     - Rejected, the level at the start of the cycle counts
   * - Register write in the cycle of an output frame start
     - The start commits the value from before the write
   * - Descriptor register write and post in one cycle
     - Impossible, AXI4-Lite writes complete one at a time
   * - W1C of a bit and a new event for it in one cycle
     - The bit stays set
   * - ``CNT_CLEAR`` and an increment
     - The counter reads 0 after the clear
   * - AW and W channels
     - Accepted independently, in either order; the write takes effect when both have
       arrived, and a read between them sees the old value
   * - Read and write to the same register in one cycle
     - The read returns the old value
   * - Several clients at the AXI master
     - The tile cache first while the output FIFO is below half full, otherwise round
       robin; the order is free as far as the C model is concerned

Algorithms
----------

Luma and decimation
~~~~~~~~~~~~~~~~~~~

Only even rows of the new frame are read. Each pixel is converted to 10-bit luma

   Y = (77 R + 150 G + 29 B + 128) >> 8

and each horizontal pair of an even row becomes one plane byte

   L(u, v) = (Y(2u, 2v) + Y(2u + 1, 2v)) >> 3

so the plane is width/2 by height/2.

Statistics
~~~~~~~~~~

The previous frame's plane is used when the previous frame exists, has the same size, and
is not bad; the frame record then has *previous valid* set. Block (bx, by) covers plane
pixels u from 8bx to 8bx + 7 and v from 8by to min(8by + 7, height/2 − 1). Its SAD is the
sum of |L − L\ :sub:`prev`| over those pixels, and it is static when the SAD is at most
``STATIC_THRESH``. Without a valid previous plane every block SAD is 0 and no block is
static. The frame SAD is the sum of the block SADs.

The histogram counts plane pixels by L >> 4. The previous frame's histogram is read back from
its frame record (bytes 64 to 127) through ID 5 before its plane, and its plane is read in
whole 64-byte lines up to the row pitch. With a valid previous plane, D is the sum over
the 16 bins of |h − h\ :sub:`prev`|, and the frame is a scene cut when
256 × D > ``SCENE_THRESH`` × N, with N the plane's pixel count. It is a repeat when
16 × frame SAD ≤ repeat threshold × N. Without a valid previous plane D is 0 and neither
flag is set. A bad frame's record has the bad flag and its statistics as computed, but sets
neither the scene-cut nor the repeat flag, and the next frame treats it as having no valid
previous plane.

The frame record is written last, after every other write of the frame has been answered,
so its bad flag covers read errors and every earlier write error. An error on the record's
own write marks the frame bad for the scheduler and in ``FRAME_STAT``, but cannot reach the
record. The repeat flag is computed whether or not cadence detection is enabled.

Motion estimation
~~~~~~~~~~~~~~~~~

The estimator finds one vector per 16 × 16 block for each field of a pair (A, B) by block
matching on the two luma planes. The forward field has one vector per block of A, pointing to
where the block's content lies in B. The backward field has one per block of B, pointing into
A. The search follows the recursive variable-step search with temporal, spatial and main paths
and the adaptive early-termination threshold of *Motion Estimation Based Frame Rate Conversion
Hardware Designs*, section Recursive Dynamically Variable Step Search. The candidate sets,
order and limits below are this block's own. Each field is computed on its own, so the order in
which the hardware interleaves the two fields has no effect on the result.

We use the frame size and settings of the pair's newer frame B. With W2 = width/2 and
H2 = height/2, plane pixels outside the plane are taken from the nearest edge pixel:

   S(u, v) = L(clamp(u, 0, W2 − 1), clamp(v, 0, H2 − 1))

For the forward field the source plane is A's and the reference plane B's. For the backward
field they swap. Vectors are stored in full-resolution pixels, while the search runs on the
half-resolution planes, so a plane offset h corresponds to the vector 2h. The ranges are
R\ :sub:`x` = min(``SEARCH_RANGE`` horizontal, 96) and R\ :sub:`y` = min(vertical, 48) in
full-resolution pixels, and H\ :sub:`x` = R\ :sub:`x` >> 1, H\ :sub:`y` = R\ :sub:`y` >> 1 on the
plane. ``clampH`` limits each component of a plane offset to ±H, and ``clampF`` each
component of a vector to ±R.

**Matching cost.** Block (bx, by) covers source pixels u = 8bx + i and v = 8by + j for i and j
from 0 to 7, with the clamping above, so a partial last block row repeats the plane's last
line. The cost of plane offset h is

   SAD(h) = Σ |S\ :sub:`src`\ (8bx + i, 8by + j) − S\ :sub:`ref`\ (8bx + i + h\ :sub:`x`, 8by + j + h\ :sub:`y`)|

over the 64 pixels. For a full-resolution vector V, let q = V >> 1 (arithmetic) and o = V & 1
per component, and let p\ :sub:`mn` = S\ :sub:`ref`\ (8bx + i + q\ :sub:`x` + m, 8by + j + q\ :sub:`y` + n),
each clamped on its own. The reference sample is p\ :sub:`00` when both o are 0,
(p\ :sub:`00` + p\ :sub:`10` + 1) >> 1 when only o\ :sub:`x` is 1, (p\ :sub:`00` + p\ :sub:`01` + 1) >> 1
when only o\ :sub:`y` is 1, and (p\ :sub:`00` + p\ :sub:`10` + p\ :sub:`01` + p\ :sub:`11` + 2) >> 2
when both are 1. SADF(V) is the sum of absolute differences against these samples, so
SADF(2h) = SAD(h). Every SAD fits in 14 bits.

**Static blocks.** A block whose statistics word in B's block statistics has the static bit
set takes the vector (0, 0) and the SAD in bits 13:0 of that word in both fields, and no
candidate is evaluated for it. This holds whatever ``POWER_CTRL`` says, so the output settings
never change a field.

**Comparison rule.** Every other block keeps a best offset and its SAD. Candidates are
evaluated in the order given below, and a candidate replaces the best only when its SAD is
strictly smaller, so among equal costs the earliest candidate wins.

**Predictors.** A full-resolution vector v from a field becomes the plane offset
clampH(v >> 1), with an arithmetic shift per component. The seven predictors are evaluated
in this order, and the first sets the initial best:

1. zero, (0, 0)
2. temporal: the vector of block (bx, by) in the same field of the previous pair, read from
   A's slot, or (0, 0) when the scheduler gives no valid previous field (the first pair after
   a size change or a history start, or a previous pair that was bad)
3. left, (bx − 1, by)
4. top, (bx, by − 1)
5. top right, (bx + 1, by − 1)
6. top left, (bx − 1, by − 1)
7. update: clampH(base + U[(bx + 2 by) mod 8]), where base is the left predictor's offset for
   bx > 0, else the top predictor's for by > 0, else (0, 0), and U is the list (1, 0), (0, 1),
   (−1, 0), (0, −1), (2, 1), (−2, −1), (1, −2), (−1, 2)

The spatial predictors 3 to 6 take the raw output vectors of this field's own earlier blocks,
before the post-processor. A neighbour outside the block grid gives (0, 0) and is still
evaluated, so every searched block evaluates exactly seven predictors.

**Early termination.** The threshold is T = max(τ, m), with τ from ``ME_THRESH`` and m the
smallest raw output SAD of the available neighbours among left, top left, top and top right in
the same field. Static neighbours count with their statistics SAD. A block with none of them
(block (0, 0)) uses T = τ. With s the best SAD after the predictors:

* if s > 2T and the budget allows the main path (below), the main path and the step search
  run;
* otherwise, if s > T and the budget allows the step search, the step search runs;
* otherwise neither runs.

**Main path.** A coarse grid over the whole range: offsets (8i, 8j) for j from −(H\ :sub:`y` >> 3)
to H\ :sub:`y` >> 3 in the outer order and i from −(H\ :sub:`x` >> 3) to H\ :sub:`x` >> 3 in the
inner order. This is M = (2 (H\ :sub:`x` >> 3) + 1)(2 (H\ :sub:`y` >> 3) + 1) candidates, 91 at the
full range. They are compared against the best from the predictors.

**Step search.** Three steps of size 4, 2 and 1. Each step takes the best c at its start and
evaluates clampH(c + size · d) for the eight directions d in the order (−1, −1), (0, −1),
(1, −1), (−1, 0), (1, 0), (−1, 1), (0, 1), (1, 1). The center of a step does not move while its
eight candidates are evaluated.

**Refinement.** Every searched block ends with a refinement at full resolution. With the best
offset h and its SAD, the start vector is V = 2h with cost SAD(h), and the eight candidates
clampF(2h + d) are evaluated with SADF in the direction order above. The block's raw output is
the best vector and its SAD.

**Candidate budget.** Each field counts the candidates it evaluates in each block row
(predictors, main path, steps and refinement; static blocks count nothing). Let *used* be the
count before the block and r = width/16 − 1 − bx the blocks after it in the row. With the cap
C = 48 × width/16 per field and block row, the main path is allowed when
used + 7 + M + 24 + 8 + 15r ≤ C, and the step search when used + 7 + 24 + 8 + 15r ≤ C. Any block
can always afford its 15 predictor and refinement candidates, so no field ever evaluates more
than C candidates in a block row, whatever the content. At 3840 wide this is 11,520 per field
and block row.

Every vector the estimator produces lies inside ±R\ :sub:`x` by ±R\ :sub:`y`.

Vector post-processing
~~~~~~~~~~~~~~~~~~~~~~

The post-processor cleans the raw fields with a 3 × 3 vector median, checks the two fields
against each other, classes every block and writes the final records. The median reuses the
pairwise distances of consecutive windows, following the data-reuse vector median filter of
*Motion Estimation Based Frame Rate Conversion Hardware Designs*, section Computation
Reductions for 3x3 VMF. The distances here are L1, |v| = |v\ :sub:`x`| + |v\ :sub:`y`|.

**Median.** For a field X and block b = (bx, by), the window is w\ :sub:`0` = b followed by
(bx − 1, by − 1), (bx, by − 1), (bx + 1, by − 1), (bx − 1, by), (bx + 1, by), (bx − 1, by + 1),
(bx, by + 1), (bx + 1, by + 1), each clamped to the block grid, so edge blocks repeat. A static
block keeps (0, 0) as its median. For any other block, the window members that are static
blocks take no part: with D\ :sub:`k` the sum over the non-static j of
|X(w\ :sub:`k`) − X(w\ :sub:`j`)|, the median M\ :sub:`X`\ (b) is X(w\ :sub:`k`) for the smallest
non-static k with the least D\ :sub:`k`. The center therefore wins ties.

We leave static blocks out because a moving edge one block wide between two still areas would
otherwise be outvoted by six zero vectors and doubled in the output. A static member is one
whose raw vector came from the static rule of `Motion estimation`_, and a repeated edge
position counts as often as it appears.

**Consistency.** The forward median vector f = M\ :sub:`F`\ (b) lands on block
l = (bx + ((f\ :sub:`x` + 8) >> 4), by + ((f\ :sub:`y` + 8) >> 4)) with arithmetic shifts, clamped to
the grid. The forward field is consistent at b when |f + M\ :sub:`G`\ (l)| ≤ 4, with G the
backward field. The backward field is consistent at b under the same rule with the roles of F
and G swapped.

**Classes.** Each block position gets one class, written into both fields' records:

.. list-table::
   :header-rows: 1

   * - Forward consistent
     - Backward consistent
     - Class
   * - yes
     - yes
     - normal
   * - no
     - yes
     - covered, use A
   * - yes
     - no
     - uncovered, use B
   * - no
     - no
     - unreliable

Without ``BIDIR_EN`` only the forward field exists, its median is taken the same way, and
every class is normal.

**Confidence.** The record of field X at b has confidence 255 − min(255, SAD\ :sub:`X`\ (b) >> 4),
halved (shifted right by one) for an unreliable block, where SAD\ :sub:`X`\ (b) is the raw
output SAD of the block itself.

**Records.** The forward record at b holds M\ :sub:`F`\ (b), the class and the forward
confidence, and the backward record M\ :sub:`G`\ (b), the class and the backward confidence.
Both carry the block's static bit from B's block statistics.
Every record of a row and the zero padding to the row pitch are written, in 64-byte lines, in
any order. The pair record is written last, once every field write of the pair has been
answered. Its word 0 holds [0] bad and [1] field valid (always 1), word 1 the number of
unreliable blocks, word 2 the sum of the forward confidences, and the rest is zero.

The pair is bad when either frame is bad, or when an estimation read (IDs 6 and 7) or a field
write of the pair returned an error. A bad pair's field records are written but their contents
are not specified, and neither are words 1 and 2 of its pair record. An error on the pair
record's own write marks the pair bad for the scheduler but cannot reach the record.

Estimation traffic
~~~~~~~~~~~~~~~~~~

For each block row the estimator reads B's block statistics row and, with a valid previous
field, the temporal rows of A's forward and backward fields (the forward row alone without
``BIDIR_EN``), all on ID 7. A beat that returns an error is taken as zero. The search window
reads both luma planes once per pair on ID 6, each line in whole 64-byte reads up to the row
pitch, and never reads a line outside the plane. The estimation of a pair therefore reads
about 0.5 bytes per input pixel and writes about 0.03.

Projection planning
~~~~~~~~~~~~~~~~~~~

The planner builds one vector, mode and side per output block from the pair's fields. A
field is sampled on its own frame's block grid, so the planner first projects it onto the
output grid. For α below 2\ :sup:`15` it uses the forward field: the block at (bx, by) with
vector v lands on the output block that contains the point
(16bx + 8 + r(α, v\ :sub:`x`), 16by + 8 + r(α, v\ :sub:`y`)), and the output block takes v.
Otherwise it uses the backward field: the block with stored vector w, which points from B
toward A, lands at (16bx + 8 + r(2\ :sup:`16` − α, w\ :sub:`x`), 16by + 8 +
r(2\ :sup:`16` − α, w\ :sub:`y`)), and the output block takes v = −w. Without ``BIDIR_EN``
the forward field is used at every phase and every class is normal. Here
r(α, v) = (α·v + 2\ :sup:`15`) >> 16 with an arithmetic shift. A block lands on the output
block that contains its landing point (x, y) when 0 ≤ x < width and 0 ≤ y < 16 × ceil(height/16),
so a point inside the partial last block row, even below the last line, counts for that row.
Any other point lands nowhere.

Where several blocks land on one output block the highest confidence wins, then the smaller
|v\ :sub:`x`| + |v\ :sub:`y`|, then the block that comes first in raster order. An output block
that no block lands on takes the vector of the block at its own position (v = −w for the
backward field). The class and
confidence that choose the mode come with the vector: the winning block's, or for a hole the
block's at the output block's own position. The displacements are then

   d\ :sub:`A` = −((v · α + 2048) >> 12), d\ :sub:`B` = (v · (2\ :sup:`16` − α) + 2048) >> 12

in 1/16 pixel, each component separately, with arithmetic shifts. Output pixel (x, y) takes
side A at (16x + d\ :sub:`A,x`, 16y + d\ :sub:`A,y`) / 16 and side B likewise.

To bound tile traffic, the planner charges every block of an output block row, in raster
order, for the tiles it adds on each side, from the vectors alone. For each 64-pixel tile
column *c* it keeps the range of frame rows [lo\ :sub:`c`, hi\ :sub:`c`] already charged in
this block row, empty at the start of the row. The lines of a block run from 16by to
min(16by + 15, height − 1). A block needs, on one side, the rows from its
first line's top tap row to its last line's bottom tap row, and the tile columns from its
first pixel's left tap column to its last pixel's right tap column. The bottom row counts
only with a non-zero vertical fraction and the right column only with a non-zero horizontal
fraction. The first and last row and column are clamped to the frame separately. Its charge
is the growth of the range of every tile column it needs, with an empty range growing by its
whole row count. A vector whose charge on either side would take that side's total for the
row past (strictly above) 2 × 17 × ceil(width/64) is rejected and charges nothing. A rejected
block takes its left neighbour's final vector instead, and, if that is rejected too or the
block is the first of its row, the zero vector. A zero vector is always accepted and charged,
even past the cap. A substitution changes only the vector; the class and confidence stay the
block's own. Pairs with no field set, bad pairs and mode policy 6 use zero vectors
throughout, which needs exactly the co-located rows.

Mode choice
~~~~~~~~~~~

Under the automatic policy, a normal block with confidence at or above the threshold uses
the motion-compensated average; below it, soft switching; an unreliable block the dynamic
median. A covered block takes side A only and an uncovered block side B only, with the
motion-compensated pixel of that side. A mode other than the average needs the co-located
pixels, which are in the cached rows only while both vertical displacements are within
±32 (two rows) after any substitution; outside that bound the block uses the average. Policies 1 to 5 force the
mode of every block and ignore the classes. Without a field set, and for a bad pair, every
block uses the average with zero vectors under every policy from 0 to 6.

Tile cache
~~~~~~~~~~

A tile is 64 pixels of one row of a frame, 256 bytes, fetched as four 64-byte reads. A read
whose 64 bytes lie wholly at or beyond width × 4 of the row is not issued, because its pixels
are never used. Every tap position is clamped to the frame, 0 to width − 1 and 0 to
height − 1, before it is fetched. A tile whose read returned SLVERR or DECERR reads as zero
for its 16 pixels of that read, is used for the pixels that were planned with it, and is then
dropped, so a later use fetches it again. All tags are invalidated at every output frame
start, so a buffer that software has reused is always read afresh. A plan record is split
into parts that pin no more tiles of one set than the set has ways, and parts are consumed in
order, so a waiting part always gets its ways.

Interpolation
~~~~~~~~~~~~~

The set of modes follows the frame interpolation techniques of *Motion Estimation Based Frame
Rate Conversion Hardware Designs*, section Frame Interpolation Hardware; the formulas below
are this block's own. All arithmetic is per color channel, on 10-bit values. The temporal weight is
w = (α + 128) >> 8, from 0 to 256. A side's motion-compensated value at position (X, Y) in
1/16 pixel, with x0 = X >> 4, fx = X & 15, y0 = Y >> 4, fy = Y & 15 and the four taps clamped
to the frame, is

   P = (p00 (16 − fx)(16 − fy) + p10 fx (16 − fy) + p01 (16 − fx) fy + p11 fx fy + 128) >> 8

With *a* and *b* the values from A and B, and A\ :sub:`0`, B\ :sub:`0` the co-located
pixels:

.. list-table::
   :header-rows: 1

   * - Mode
     - Value
   * - Average (1)
     - m = (a (256 − w) + b w + 128) >> 8
   * - Static median (2)
     - med(A\ :sub:`0`, B\ :sub:`0`, m)
   * - Dynamic median (3)
     - med(a, b, (A\ :sub:`0` + B\ :sub:`0` + 1) >> 1)
   * - Cascaded median (4)
     - med(static median, dynamic median, m)
   * - Soft switching (5)
     - k = 256 − min(256, 2 |a − b|), value (m k + l (256 − k) + 128) >> 8 with
       l = (A\ :sub:`0` (256 − w) + B\ :sub:`0` w + 128) >> 8
   * - Side A only, side B only
     - a, b

A LONE output frame and mode policy 7 copy A (or, under policy 7, B when α ≥ 2\ :sup:`15`)
exactly.

Block overlap
~~~~~~~~~~~~~

Pixels within two of a block edge that has a neighbour block inside the frame are blended
with the value computed with the neighbour's vector and the own block's mode and side. The
neighbour weight in eighths is 3 for the pixel next to the edge and 1 for the one after it,
so across an edge the own weights run 7, 5 | 5, 7. With n\ :sub:`h` and n\ :sub:`v` the
horizontal and vertical neighbour weights (0 outside their zones) the output is

   (own (8 − n\ :sub:`h` − n\ :sub:`v`) + h n\ :sub:`h` + v n\ :sub:`v` + 4) >> 3

Where the neighbour's vector equals the own, the result equals the own value, so zones of
equal vectors cost nothing.

Fallback
~~~~~~~~

The fallback protects the output when the vectors cannot be trusted. It keeps a fade level F
from 0 to 256, where 256 means full motion compensation and 0 means zero vectors. F is 256
after reset and while ``FALLBACK_CTRL.enable`` is 0, and with the enable at 0 nothing below
applies. At each output frame start that shows a pair, after the output settings are
committed, the fallback takes the pair record of the pair (see `Vector post-processing`_) and
frame B's scene-cut flag, and applies the first rule that matches:

1. B has the scene-cut flag: the frame is shown as under mode policy 7 (a copy of A below
   α = 2\ :sup:`15`, otherwise of B), and F becomes 0. The output therefore never
   interpolates across a cut.
2. The pair has a field set and is not bad: with n the number of blocks of the frame, U the
   pair record's unreliable count and S its sum of forward confidences, the pair is *low*
   when 4U > n or S < low × n, and *high* when it is not low and S ≥ high × n, with low and
   high from ``FALLBACK_CTRL``. F becomes max(0, F − step) for a low pair and
   min(256, F + step) for a high one, and otherwise keeps its value.
3. Otherwise F keeps its value.

Frames shown alone leave F as it is. Every frame's displacements are computed with the faded
weights α\ :sub:`A` = (α · F + 128) >> 8 and α\ :sub:`B` = ((2\ :sup:`16` − α) · F + 128) >> 8
in place of α and 2\ :sup:`16` − α:

   d\ :sub:`A` = −((v · α\ :sub:`A` + 2048) >> 12), d\ :sub:`B` = (v · α\ :sub:`B` + 2048) >> 12

The tile cap charges these faded displacements. Projection, the temporal weight w and the
mode choice keep the unfaded α. With F = 256 the weights equal α and 2\ :sup:`16` − α, so a
confident pair is interpolated exactly as without the fallback, and with F = 0 the frame is a
linear blend. The fade level a frame used and whether rule 1 applied are in its output frame
record.

For example, with step 32 a pair that turns low at F = 256 reaches the linear blend after
eight output frames, which is 67 ms at 120 Hz, and a cut followed by confident pairs returns
to full motion compensation over the same eight frames.

Power
~~~~~

Every unit's datapath clock runs only while the unit has work, through its own clock gate,
and ``i_test_mode`` or ``POWER_CTRL`` bit 0 at 0 keeps every gate open. The SAD array's clock
runs only while a candidate is in its pipeline, so static blocks, which take no candidates,
cost no SAD cycles. ``SAD_EN_COUNT`` and ``INTERP_EN_COUNT`` count the cycles in which the SAD
array's and the interpolator datapath's gates are enabled, test mode included.

Two output settings let the interpolator skip work. They change output pixels, so the model
follows them, and neither changes a field.

* Bit 1, skip static blocks: an output block of an interpolated frame is copied from A when
  the record at its own position in the field the frame uses has the static bit and its final
  vector after projection and the tile cap is (0, 0). All 256 pixels, its overlap zones
  included, are exact copies of A, and the interpolator datapath is gated for its beats.
  Neighbouring blocks blend their own edge zones with it as usual.
* Bit 2, skip repeats: a frame that shows a pair at α = 0 is an exact copy of A, like a
  frame shown alone.

A frame shown alone, a policy 7 frame and a frame under rule 1 of the fallback are always
copies with the datapath gated.
