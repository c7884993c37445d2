Known issues
============

Each entry is one line with its reason. Features that are not built come first, then
targets that are missed, then weaknesses found by tests, runs or reasoning.

Not built
---------

* Film cadence detection, lock and repeat merging: not built. The decimator's repeat flag is
  computed and reported, but nothing acts on it, so ``CADENCE_CTRL`` has no effect, film is
  interpolated as video, and the locked-film cases of the plan review (R1, R6 with film, E5)
  are not covered.
* Coverage and formal are not part of CI yet. One-expression forms of the top-level and
  scheduler invariants exist for SymbiYosys, and a bounded proof of the scheduler's slot
  ownership was run outside the repository, but no ``make formal`` target exists.

Targets
-------

* Luma PSNR of at least 32 dB in 90 % of interpolated frames: 156 of 227 frames (68 %) with
  ``make quality`` at the register reset values. This was the first attempt (static blocks
  left out of the vector median). With the fallback off and ``ME_THRESH`` at 64 the model
  reaches 169 of 227 (74 %). The losses are on the testsrc2 pans, where flat static blocks
  surround moving edges, and on ``noise_320``, which no interpolation can predict.
* Mean PSNR at most 1 dB below minterpolate in mci mode: met on 16 of the 20 sequence and
  rate pairs that have a minterpolate figure (``make quality``). Missed on
  ``testsrc2_frac_640`` at 24 Hz (29.9 dB against 35.9 dB) and 60 Hz (38.8 against 40.1),
  ``sprites_320`` at 60 Hz (38.1 against 39.8) and ``testsrc2_range_320`` at 60 Hz (24.7
  against 32.4).
* One interpolated 3840x2160 frame in 3.2 M cycles with estimated vectors: 3,399,820 cycles
  for the panned pair at α = 1/2 (``make perf-vec``, before the tile cache's two-lane rework,
  which has not been measured there). The sprite pair took 3.08 and 3.10 M cycles. The
  zero-vector frame takes 3,030,492 cycles (``make perf``).
* Power: the share of cycles with the SAD array and interpolator enables low on still content
  and locked 3:2 film has not been measured, because no test drives those streams and cadence
  is not built. The plan review (R10) already shows that a full-frame film pan cannot reach
  90 %.
* 400 MHz timing: the estimation units meet 2,500 ps at the WC corner before placement (see
  the README). ``fst_tcache`` after its rework has no figure, because its synthesis did not
  finish in the time available. The last figure, on the earlier tile cache, was −2402 ps.
* ``make pnr`` has not completed on the current RTL, and the block is larger than 40,000
  cells, so it must go unit by unit or at reduced sizes.

Weaknesses
----------

* ``POWER_CTRL`` bit 2 (skip repeats) resets to 0. With it set, the ``tile_error``,
  ``tile_once_error`` and ``me_tile_error`` tests show one 64-byte group of pixels in one
  output frame that differs from the model, on both builds and with either tile cache; the
  cause has not been found. With the bit at its reset value these tests pass.
* The tile cache keeps three copies of its data per side (own lane, neighbour lane and
  co-located pixels), 384 KB at full size against the 128 KB of the plan, so that a beat
  reads both lanes and the co-located pixels in one cycle.
* A tile whose read failed stays in use for its run of consecutive parts before it is
  dropped. Results for an address that fails on every read are unchanged, and a one-time
  failure leaves the affected pixels undefined as the specification allows.
* ``fst_interp`` maps to about 111,000 ASAP7 cells and cannot be reduced by the frame-size
  parameters.
* The search-window unit test also passes with the loader's ring limit raised by eight
  lines, which lets it overwrite the top of the current window. It needs a case that holds a
  row until the loader reaches its limit and then reads the window's top lines.
* The decimator's previous-plane reads are capped at 4 outstanding, so ingest with a
  previous frame runs 7 to 24 % slower than without one at narrow widths.
* The planner's check pass over the field adds about 81,000 cycles before the first record of
  a 3840x2160 interpolated frame (estimated, not run). A one-time error in its second pass is
  not tested.
* The estimation traffic of 1.080 bytes per input pixel from ``make perf-me`` was read before
  the planner's field reads had their own counter, so it includes about 0.03 bytes of them.
* The tile-cache testbench has no cycle-limit plusarg, so a tile-cache mutant that hangs runs
  to its longest wait.
* ``make ci`` took about 20 minutes on 8 cores in one run of ``.ci/run``. It has not been
  timed on a 2-core machine, where it must finish within two hours.
* The top-level scoreboard reads each output frame record while the stream sink holds the new
  frame's first beat, so it relies on the next frame not starting before that; a record
  overwritten before it is read fails the test with an explicit error.
* One mutant is waived as equivalent (``dv/mutants/mutants.tsv`` gives the reason).
