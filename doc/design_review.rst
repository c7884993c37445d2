Design review
=============

The plan was reviewed twice before and during design, each time by working concrete cases
through it. The tables keep every fault that held, its severity, the fix and the test or run
that covers it. A case marked *not yet covered* has its rule in the specification, but the
unit it needs is not built; each such case is also in the known-issues list.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Locked 3:2 film with slots indexed by sequence number: the slot of the held frame is
       needed again, ingest stops and the output repeats for ever.
     - high
     - Five slots from a free list; a merged repeat frees its slot early; the unretired
       bound is stated.
     - Free list: every top-level scheduling test. Locked film: not yet covered
       (cadence detector not built).
   * - R2
     - Median and soft-switching modes need co-located taps, and vertical motion makes every
       row be fetched twice.
     - high
     - Co-located taps come from the cached rows, and only within ±2 rows; the fallback acts
       on vectors and phase.
     - Mode bound: ``interp`` unit test (modes at the bound). 3840x2160 traffic with vertical
       motion: not yet covered (no vectors before the estimator).
   * - R3
     - A setting committed at output frame start changes in the middle of an estimation.
     - high
     - Frame settings travel in the descriptor; output settings commit at output frame start.
     - ``frame_settings`` and ``out_commit`` top-level tests.
   * - R4
     - A size change drops held frames and reads queued old-size frames at the new size.
     - high
     - Size is a frame setting; the older frame repeats across the boundary.
     - ``size_change`` top-level test, both directions.
   * - R5
     - Read bandwidth at 50 Hz and on locked film exceeds the latency bound.
     - high
     - The decimator reads even rows only and holds up to 32 reads.
     - Even-row reads: the ``ingest_*`` tests compare the ingest read counters with the
       model. The 50 Hz and film runs with every stage active: not yet covered.
   * - R6
     - An ingest read error corrupts two pairs and the cadence state with one pair marked.
     - medium
     - Error beats read as zero, the frame is bad, both pairs use zero vectors, statistics
       involving it update nothing.
     - ``ingest_error`` and ``write_error`` top-level tests. The locked 3:2 stream: not yet
       covered (cadence not built).
   * - R7
     - Tile fills read past the buffer when the width is not a multiple of 64.
     - medium
     - No read touches a byte past width × 4 of a row.
     - ``decerr_outside`` top-level test (208-pixel width, DECERR outside every buffer). Vectors
       pointing off the right and bottom edges: ``tcache`` unit test only.
   * - R8
     - Error zeros from the tile cache depend on output stalls.
     - medium
     - A bad tile reads as zero and is dropped after use; a one-time failure leaves that
       frame's affected pixels undefined.
     - ``tcache`` unit test, ``tile_error`` (persistent) and ``tile_once_error`` top-level tests.
   * - R9
     - The search window cannot return unaligned candidates or the 10x10 refinement region.
     - medium
     - Even and odd 16-byte words per line bank.
     - Not yet covered (search window not built).
   * - R10
     - The power target cannot hold on locked film with full-frame motion.
     - high
     - None in the architecture; the limit is stated and measured.
     - Not yet covered (power manager and cadence not built).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - At 3840 wide with a 16,384-byte stride every row of a tile column falls into one set,
       and a record whose own and neighbour vectors differ vertically needs more tiles of
       that set than it has ways, so the planner waits for ever.
     - high
     - Records are split into parts that never need more tiles of one set than there are
       ways, consumed in order.
     - ``tcache`` unit test (every way pinned). Non-zero vectors at the top level: not yet
       covered.
   * - S2
     - Vectors are scaled but stay on the input frame's block grid, so moving edges land in
       the wrong blocks at α = 0.4.
     - high
     - The planner projects each field onto the output block grid at phase α.
     - Not yet covered (no field sets before the estimator).
   * - S3
     - Blocks with unrelated vertical motion make tiles be fetched several times, far past
       the traffic and cycle targets.
     - high
     - A cap on tiles added per block row, counted from vectors alone.
     - Not yet covered (no field sets before the estimator).
   * - S4
     - After a pause the last frame is never shown, and a repeat needs a frame that may
       have been retired.
     - high
     - A missing successor shows A alone and holds the timeline; the frame before retires.
     - ``pause`` top-level test.
   * - S5
     - With 64x64 frames in four adjacent buffers the cache keeps a reused buffer's old
       pixels for ever.
     - high
     - Every tag is invalidated at each output frame start.
     - ``buffer_reuse`` and ``buffer_reuse_16k`` top-level tests.
   * - S6
     - A forward PTS jump stalls the video for the length of the jump.
     - high
     - A step above ``PTS_GAP`` is a discontinuity and costs one input period.
     - ``pts_gap`` top-level test.
