# Forestay-FRC

Forestay-FRC is a motion-compensated frame rate up-converter for 3840x2160 10-bit RGB video,
the judder-removal stage of a 4K 120 Hz television SoC. It reads 24 to 60 Hz input frames
from DRAM through one 256-bit AXI4 master, takes descriptors and settings on a 32-bit
AXI4-Lite port, and streams 120 Hz output on a 128-bit AXI4-Stream at four pixels per clock.
The design targets one 400 MHz clock on ASAP7.

```
 AXI4-Lite, irq ── fst_regs ── fst_sched ── fst_fallback ── stage contexts, start and done
                                   │
 ingest          fst_decim ────────┤ luma plane, block statistics, scene cut
 estimation      fst_swin ── fst_me (fst_sad_array) ── fst_vpp ── final fields
 interpolation   fst_plan ── fst_tcache ── fst_interp ── fst_out ── AXI4-Stream
 memory          fst_axi_master (8 IDs, 64 reads, 8 writes) ── AXI4 master
 power           fst_pwr and each unit's own clock gate
```

The specification is [doc/interface.rst](doc/interface.rst): ports, registers, descriptor and
scheduling rules, DRAM formats and the bit-exact algorithms. The software view is the
register header [sw/fst_regs.h](sw/fst_regs.h). [doc/design_review.rst](doc/design_review.rst)
keeps the plan reviews and [doc/known_issues.rst](doc/known_issues.rst) lists what is missing
or failing.

## What works

Everything below runs at the top level under the testbench and is compared bit for bit
with the C reference model: every workspace write (luma planes, statistics, frame records,
vector fields and pair records), every output frame record and every output pixel.

- AXI4-Lite register block with independent AW and W acceptance, every register of the
  map, output settings committed at output frame start, the four-deep descriptor queue with
  its SLVERR rejects, sticky errors with first-error capture, W1C interrupts, the output
  frame record, the retire counter and the cycle, enable and traffic counters.
- Frame scheduler with the five-slot free list, PTS normalization (wrap, non-increasing
  timestamps, discontinuities above `PTS_GAP`), the 16.16 output timeline with a sequential
  phase divider, repeat with hold for a late frame or a pause, size boundaries and in-order
  retirement.
- Luma decimator reading even rows only, writing the half-resolution plane, block
  statistics, static map and frame record, with scene-cut and repeat flags and the
  bad-frame rules for read and write errors.
- Search-window buffer with a 64-line ring per plane in eight even/odd-word banks, one 8x8
  candidate or half of a 10x10 refinement region per cycle, edge clamping.
- Motion estimator with forward and backward field engines sharing one 64-PE SAD array:
  seven predictors (zero, temporal, four spatial, update), the adaptive early-termination
  threshold, the main-path grid, the 4/2/1 step search, half-sample refinement at full
  resolution, static-block skipping and the per-row candidate budget.
- Vector post-processor with the data-reuse 3x3 vector median (static blocks left out), the
  forward/backward consistency check, occlusion classes, confidences and the pair record.
- Interpolation path: projection planner with the field path, tile cap and mode choice,
  set-associative tile cache delivering both vector lanes and the co-located pixels of a beat
  in one cycle, the interpolator with all five modes, sides and overlap blending, and the
  AXI4-Stream output.
- Reliability fallback: fade level per output frame from the pair's confidence, cut frames
  shown as a repeat of the nearer frame, faded displacements.
- Power settings: clock gates per unit (the power manager adds the estimator's and the
  planner's), static blocks copied from A with the interpolator datapath gated, phase-zero
  repeats as copies, and the SAD-array and interpolator enable counters.
- AXI4 master with per-ID caps, tile-cache priority, per-ID in-order routing and error
  capture.

Not built yet: film cadence detection and lock. The full list is in the known issues.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | SystemVerilog RTL, one module per file, file lists `fst_default.f` and `fst_minimal.f` |
| `dv/tb/` | Class-based top-level testbench for Verilator |
| `dv/model/` | Bit-exact C reference model, called through DPI-C |
| `dv/unit/` | Unit testbenches of the AXI master and storage, the planner, the tile cache, the interpolator, the search window with the SAD array, and the estimator |
| `dv/gen/`, `dv/tests/cases/` | Sequence generators and test inputs written by the project |
| `dv/mutants/` | Deliberate one-line RTL faults and the tests that catch them |
| `syn/` | Lint waivers, elaboration check, synthesis and layout scripts |
| `sw/` | C register header |

## Build options

The default build sets `CADENCE_EN`, `BIDIR_EN` and `CMF_EN`; the minimal build clears all
three (`make` passes `-GCADENCE_EN=0 -GBIDIR_EN=0 -GCMF_EN=0`). `MAX_WIDTH` and `MAX_HEIGHT`
size the RAMs.

## Testing

The test command, which CI runs through `.ci/run`, is

```
make ci
```

It runs `lint` (Verilator `-Wall` and slang on both builds), `elab` (Yosys through
read_slang on both builds, failing on a latch outside the clock-gate wrapper, a combinational
loop, or an undriven or multiply driven net), `test` (C model self-tests, unit testbenches and
top-level tests on both builds, with assertions on and random initial state) and `mutants`.
Three streams run at once: lint, elab, the model and the unit tests in turn; the top-level
tests of both builds; and the mutants. Each part keeps its log in `build/ci/`, and the last
line sums every part's counts. One run of `.ci/run` on a clean clone took about 20 minutes on
an 8-core machine; it has not been timed on 2 cores. Tools used: Verilator 5.052, slang, Yosys with read_slang, gcc,
Python 3 with NumPy, and ffmpeg from Debian.

## Results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Both fields of a 3840x2160 60 Hz pair (panned testsrc2) | ≤ 6.5 M cycles | 1,368,819 | `make perf-me` |
| Estimation traffic, 3840x2160 | ≤ 1.5 B per input pixel | 1.080 (the decimator's even-row read, 2.000, on its own line) | `make perf-me` |
| Cycles per interpolated 3840x2160 frame, estimated vectors | ≤ 3.2 M | 3,399,820 (pan at α = 1/2), 3.08 M and 3.10 M (sprites), before the tile cache's two-lane rework | `make perf-vec` |
| Tile reads per interpolated frame, estimated vectors | ≤ 2.5 frames | 2.11 (pan), 2.02 (sprites) | `make perf-vec` |
| Cycles per interpolated 3840x2160 frame, zero vectors | ≤ 3.2 M | 3,030,492 | `make perf` |
| Luma PSNR ≥ 32 dB | 90 % of frames | 68 % (156 of 227) | `make quality` |
| Mean PSNR against minterpolate mci | ≤ 1 dB below | met on 16 of the 20 sequence and rate pairs that have a minterpolate figure | `make quality` |
| SAD array and interpolator enables low on still and locked film | ≥ 90 % of cycles | not measured | |

The perf figures come from single runs against the 400 ns memory model with no stalls. The
quality figures are the C model's, which the top-level tests match bit for bit on the first
frames of each sequence.

Synthesis before placement, ASAP7 WC corner at 2,500 ps, one unit at a time
(`UNITS=<unit> bash syn/synth.sh <folder>`):

| Unit | Build | Worst slack | Cells | RAM macros |
| --- | --- | --- | --- | --- |
| `fst_sad_array` | both | +102 ps | 9,137 | none |
| `fst_swin` | both | +50 ps | 82,951 | 256 |
| `fst_me` | default | +574 ps | 47,366 | 24 |
| `fst_me` | minimal | +610 ps | 40,325 | 12 |
| `fst_vpp` | default | +1 ps | 45,218 | 54 |
| `fst_vpp` | minimal | +53 ps | 28,523 | 27 |
| `fst_interp` | default | 0 ps | 145,371 | none |

The worst paths of `fst_sad_array`, `fst_swin`, `fst_vpp` and `fst_interp` run from an input
port into a clock-gate latch, which borrows time; their register-to-register slack is about
+900 ps or more. `fst_tcache` has no current figure (see the known issues). The whole block
is far above 40,000 cells, so `make pnr` must take it unit by unit, and it has not completed
on the current RTL.
