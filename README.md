# Forestay-FRC

Forestay-FRC is a motion-compensated frame rate up-converter for 3840x2160 10-bit RGB video,
the judder-removal stage of a 4K 120 Hz television SoC. It reads 24 to 60 Hz input frames
from DRAM through one 256-bit AXI4 master, takes descriptors and settings on a 32-bit
AXI4-Lite port, and streams 120 Hz output on a 128-bit AXI4-Stream at four pixels per clock.
The design targets one 400 MHz clock on ASAP7.

```
 AXI4-Lite, irq ── fst_regs ── fst_sched ───────── stage contexts, start and done
                                   │
 ingest          fst_decim ────────┤ luma plane, block statistics, scene cut
 estimation      (not built: every pair is interpolated with zero vectors)
 interpolation   fst_plan ── fst_tcache ── fst_interp ── fst_out ── AXI4-Stream
 memory          fst_axi_master (8 IDs, 64 reads, 8 writes) ── AXI4 master
```

The specification is [doc/interface.rst](doc/interface.rst): ports, registers, descriptor and
scheduling rules, DRAM formats and the bit-exact algorithms. The software view is the
register header [sw/fst_regs.h](sw/fst_regs.h). [doc/design_review.rst](doc/design_review.rst)
keeps the plan reviews and [doc/known_issues.rst](doc/known_issues.rst) lists what is missing
or failing.

## What works

Everything below runs at the top level under the testbench and is compared bit for bit
with the C reference model.

- AXI4-Lite register block with independent AW and W acceptance, every register of the
  map, output settings committed at output frame start, the four-deep descriptor queue with
  its SLVERR rejects, sticky errors with first-error capture, W1C interrupts, the output
  frame record, the retire counter and the cycle and traffic counters.
- Frame scheduler with the five-slot free list, PTS normalization (wrap, non-increasing
  timestamps, discontinuities above `PTS_GAP`), the 16.16 output timeline with a sequential
  phase divider, repeat with hold for a late frame or a pause, size boundaries and in-order
  retirement.
- Luma decimator reading even rows only, writing the half-resolution plane, block
  statistics, static map and frame record, with scene-cut and repeat flags and the
  bad-frame rules for read and write errors.
- Interpolation path for pairs without a field set: planner, set-associative tile cache
  with pinning, 16 misses in flight, edge clamping, read-error zeroing and per-frame tag
  invalidation, the interpolator with all five modes, sides and overlap blending (the modes
  and overlap are exercised by the unit testbench, since no vectors exist yet at the top
  level), and the AXI4-Stream output.
- AXI4 master with per-ID caps, tile-cache priority, per-ID in-order routing and error
  capture.

The planner's field path (projection onto the output grid, the per-row tile cap, mode choice
and neighbour vectors) is built and passes its unit testbench, but no top-level test reaches
it until the estimator writes fields. Not built yet: the search-window buffer, motion
estimator, vector post-processor, cadence detection, the fallback and the power manager. The
full list is in the known issues.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | SystemVerilog RTL, one module per file, file lists `fst_default.f` and `fst_minimal.f` |
| `dv/tb/` | Class-based top-level testbench for Verilator |
| `dv/model/` | Bit-exact C reference model, called through DPI-C |
| `dv/unit/` | Unit testbenches of the AXI master and storage, the planner, the tile cache and the interpolator |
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
loop, or an undriven or multiply driven net), `test` (C model self-test, unit testbenches and
top-level tests on both builds, with assertions on and random initial state) and `mutants`.
Tools used: Verilator 5.052, slang, Yosys with read_slang, gcc, Python 3 with NumPy, and
ffmpeg from Debian.

## Results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Cycles per interpolated 3840x2160 frame (zero vectors) | ≤ 3.2 M | 3,014,348 | `make perf` |
| Reads per interpolated frame (zero vectors) | ≤ 2.5 frames | 1.99 frames (66.35 MB) | `make perf` |
| Luma PSNR ≥ 32 dB | 90 % of frames | 5 % (10 of 182), zero-vector blend | `make quality` |
| Mean PSNR against minterpolate mci | ≤ 1 dB below | 19.1 to 33.0 dB against 26.2 to 41.3 dB | `make quality` |
| Both fields of a 60 Hz pair | ≤ 6.5 M cycles | not measured, no estimator | |
| Estimation traffic | ≤ 1.5 B per input pixel | not measured, no estimator | |
| SAD array and interpolator enables low on still and locked film | ≥ 90 % of cycles | not measured, no power manager | |
| Worst WC setup slack at 2.5 ns, full size, before placement | ≥ 0 ps | −2402 ps in `fst_tcache` (macro write-address fanout), other units +875 ps or more | `make synth` |

`make synth` and `make pnr` run the OpenROAD flow for ASAP7 outside CI and take tens of
minutes; `make pnr` has not completed on the current RTL. The perf figures come from one run
of the `perf_4k` test against the 400 ns memory model
with no stalls. They describe the zero-vector path only; motion vectors add neighbour and
co-located tap cycles and tile overfetch.
