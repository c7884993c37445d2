Known issues
============

Each entry is one line with its reason. Features that are not built yet come first, then
targets that are missed, then weaknesses found by tests, probes or reasoning.

Not built
---------

* Search-window buffer, motion estimator and vector post-processor: not built yet, so no
  pair has a field set and every output frame is a zero-vector blend or a copy.
* Film cadence detection, lock and repeat merging: not built; the decimator's repeat flag is
  computed but nothing acts on it, so the locked-cadence slot case (R1) is not covered.
* Reliability fallback and power manager: not built; ``FALLBACK_CTRL`` and ``POWER_CTRL``
  bits 1 and 2 have no effect, and ``SAD_EN_COUNT`` stays 0.
* Coverage, formal and layout runs (``coverage``, ``formal``, ``pnr``) are not part of CI yet,
  because not every unit runs at the top level.

Targets
-------

* Luma PSNR of at least 32 dB in 90 % of interpolated frames: not met, because without the
  estimator every interpolated frame is a linear blend (figures from ``make quality``).

Weaknesses
----------

* The tile cache delivers one lane per cycle. A beat with a neighbour lane takes one more
  cycle and one whose co-located pixels are not among its own taps another, which with real
  vector fields may cost about 1.8 cycles per beat, past the 3.2 M cycle target. Zero-vector
  beats run at one per cycle.
