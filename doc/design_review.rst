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
     - ``swin`` unit test (reads at every horizontal offset mod 16 and at both vertical
       window limits, one per cycle), ``me`` unit test (refinement regions).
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
     - ``tcache`` unit test (every way pinned) and the top-level ``me_wide_3840`` test
       (3840 wide, 16,384-byte stride, blocks with different vertical vectors).
   * - S2
     - Vectors are scaled but stay on the input frame's block grid, so moving edges land in
       the wrong blocks at α = 0.4.
     - high
     - The planner projects each field onto the output block grid at phase α.
     - ``plan`` unit test, and the top-level ``me_pan_*``, ``me_sprites_60_320`` and
       ``me_occlusion_320`` tests with estimated fields.
   * - S3
     - Blocks with unrelated vertical motion make tiles be fetched several times, far past
       the traffic and cycle targets.
     - high
     - A cap on tiles added per block row, counted from vectors alone.
     - ``plan`` unit test and the top-level ``me_noise_cap`` test.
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

Third review
------------

The estimation stage's specification was reviewed before its tests ran, against the
requirements, the plan and the unit contracts. The reviewer enumerated every candidate and
refinement sample against the search-window contract for heights from 64 to 2160 and every
vertical range, recomputed the candidate, window-load and traffic budgets, and found the
estimator's text fully determined. The faults were in the surrounding rules.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - 64x76 at α = 1/8 with two blocks of the partial last block row moving up by 32 and
       8 lines: the tile cap accepts or rejects the second block depending on whether its
       last line is taken as 79 or 75.
     - medium
     - The lines of a block run to min(16by + 15, height − 1).
     - ``plan`` unit test (random heights, most with a partial last block row, against the
       testbench's own reference), and the top-level tests at 320x180 and 640x360.
   * - E2
     - 320x180 at α = 1/4: a block lands at y = 184, below the last line but inside the
       partial block row, and one reading makes it win an output block while the other
       leaves a hole.
     - medium
     - A landing point counts when 0 ≤ y < 16 × ceil(height/16).
     - As E1.
   * - E3
     - A one-time error on the planner's field read could mark the shown pair bad, so later
       frames of the pair and the next pair's temporal predictor would depend on timing.
     - medium
     - Only the estimator's own reads and field writes mark the estimated pair bad. A
       planner read error gives that output frame zero vectors.
     - Top-level estimation error tests.
   * - E4
     - An all-static last block row released before its window has loaded lets the pair
       finish with window reads still outstanding, so a late error cannot mark it bad.
     - medium
     - The estimator starts a row only once its window is loaded, static rows included.
     - ``me`` unit test, and the ``swin`` unit test's release checks.
   * - E5
     - The workspace rule frees slots only in posting order, which contradicts the early
       release of a merged cadence repeat.
     - low
     - A merged repeat is exempt, as the cadence section says.
     - Not yet covered (cadence detector not built).
   * - E6
     - At 320x180 row padding raises the estimation traffic to about 1.35 B per input pixel,
       and the planner's field reads were counted with the estimator's.
     - low
     - The planner's reads have their own counter, and the target is measured at
       3840x2160.
     - ``perf_me_4k``.
   * - E7
     - A row that finishes its search quickly waits for the window to load, so a row change
       does wait in that case.
     - low
     - None needed: still content is load-bound at about 1.33 M cycles per 3840x2160 pair,
       well inside 6.5 M.
     - ``swin`` unit test measures the load time.
   * - E8
     - ``POWER_CTRL`` bit 1, an output setting, could be read as switching the estimator's
       static skip, which would make fields depend on output timing.
     - low
     - The estimator always skips static blocks. Bit 1 acts on the interpolator alone.
     - ``me`` unit test (static blocks under every setting).
   * - E9
     - A hole in backward mode could take w or −w from its own position.
     - low
     - The hole takes v = −w.
     - ``plan`` unit test (random backward fields against the testbench's own reference).
