Known issues
============

Each entry is one line with its reason. Features that are not built come first, then
targets that are missed, then weaknesses found by tests, runs or reasoning.

Not built
---------

* Search-window buffer, motion estimator and vector post-processor: not built, so no pair
  has a field set and every output frame at the top level is a zero-vector blend or a copy.
* The planner's field path (projection, tile cap, mode choice, neighbour vectors) is built
  and passes its unit testbench, but no top-level test reaches it until the estimator writes
  fields.
* Film cadence detection, lock and repeat merging: not built. The decimator's repeat flag is
  computed but nothing acts on it, so the locked-cadence slot case and the locked 3:2 stream
  with an ingest error are not covered.
* Reliability fallback and power manager: not built. ``FALLBACK_CTRL`` and ``POWER_CTRL``
  bits 1 and 2 have no effect, ``SAD_EN_COUNT`` stays 0, and each unit gates its own clock.
* The static map is written by the decimator but not read by the planner.
* Coverage and formal targets are not part of CI yet, because not every unit runs at the top
  level. No one-expression forms of the assertions exist for SymbiYosys.

Targets
-------

* Luma PSNR of at least 32 dB in 90 % of interpolated frames: 5 % (10 of 182) measured by
  ``make quality``, because without the estimator every interpolated frame is a linear blend.
* Mean PSNR at most 1 dB below minterpolate in mci mode: 19.1 to 33.0 dB against 26.2 to
  41.3 dB per sequence (``make quality``), for the same reason.
* Field time, estimation traffic and the power targets cannot be measured before the
  estimator and power manager exist.
* 400 MHz timing: ``make synth`` on the full-size default build gave a worst WC setup slack of
  −2402 ps in ``fst_tcache``, on a net from one register to the write address of 128 RAM
  macros and on a lookup net with fanout 137. This is before placement and buffering; every
  other unit meets with 875 ps or more. Only one attempt has been made.
* ``make pnr`` has not completed on the current RTL. One run on an earlier minimal 320x180
  build, without the tile cache and planner, showed no setup violation after global routing
  and one hold violation of −0.019 ps at the fast corner, and was stopped during detailed
  routing.

Weaknesses
----------

* The tile cache delivers one lane per cycle. A beat with a neighbour lane takes one more
  cycle and one whose co-located pixels are not among its own taps another, which with
  varied vector fields may cost about 1.8 cycles per beat, past the 3.2 M cycle target.
  Zero-vector beats run at one per cycle.
* ``fst_tcache`` keeps a 256-entry wait FIFO of 1,513-bit parts in flops, outside the RAM
  wrappers, which synthesis mocks as one row, so its area and timing are not measured.
* ``fst_interp`` maps to about 111,000 ASAP7 cells and cannot be reduced by the frame-size
  parameters, so a layout of the whole block must go unit by unit.
* The decimator's previous-plane reads are capped at 4 outstanding, so ingest with a previous
  frame runs 7 to 24 % slower than without one at narrow widths.
* The planner's check pass over the field adds about 81,000 cycles before the first record of
  a 3840x2160 interpolated frame (estimated, not run). A one-time error in its second pass
  gives zero records for that beat and is not tested.
* The top-level scoreboard reads each output frame record while the stream sink holds the new
  frame's first beat, so it relies on the next frame not starting before that; a record
  overwritten before it is read fails the test with an explicit error.
* The strict-timing check of the output records has not been seen failing in a run; it rests
  on a reading of the model's code.
* One mutant is waived as equivalent (``dv/mutants/mutants.tsv`` gives the reason).
* ``make ci`` took 63 minutes on 8 cores against an aim of ten, mostly in ``mutants``: each
  top-level mutant rebuilds the testbench, and a tile-cache mutant that hangs runs every
  tile-cache unit test to its cycle watchdog.
