#!/usr/bin/env python3
"""Recomputes the decimator output and zero-vector output frames of a model run in NumPy."""

import argparse
import os
import sys

import numpy as np

STATIC_THRESH = 64
SCENE_THRESH = 128
REPEAT_THRESH = 16
CUT = 0x100


def read_sequence(folder, rate):
    info = {}
    with open(os.path.join(folder, "sequence.txt"), encoding="ascii") as handle:
        for line in handle:
            key, *values = line.split()
            if key == "rate" and int(values[0]) == rate:
                info["frames"] = [int(v) for v in values[4:]]
                info["period"] = int(values[2])
            elif key in ("width", "height", "ticks_per_frame"):
                info[key] = int(values[0])
    return info


def load(path, width, height):
    return np.fromfile(path, dtype="<u4").reshape(height, width)


def channels(words):
    return [(words >> shift) & 1023 for shift in (20, 10, 0)]


def luma_plane(words):
    red, green, blue = (c.astype(np.int64) for c in channels(words[0::2]))
    luma = (77 * red + 150 * green + 29 * blue + 128) >> 8
    return ((luma[:, 0::2] + luma[:, 1::2]) >> 3).astype(np.int64)


def round64(value):
    return (value + 63) // 64 * 64


def statistics(plane, prev):
    plane_h, plane_w = plane.shape
    cols, rows = plane_w // 8, (plane_h + 7) // 8
    hist = np.bincount((plane >> 4).reshape(-1), minlength=16)
    sads = np.zeros((rows, cols), dtype=np.int64)
    flags = 0
    diff = 0
    static = np.zeros((rows, cols), dtype=bool)
    if prev is not None:
        absdiff = np.abs(plane - prev[0])
        for by in range(rows):
            for bx in range(cols):
                sads[by, bx] = absdiff[8 * by:8 * by + 8, 8 * bx:8 * bx + 8].sum()
        static = sads <= STATIC_THRESH
        diff = int(np.abs(hist - prev[1]).sum())
        count = plane.size
        flags = 2
        if 256 * diff > SCENE_THRESH * count:
            flags |= 4
        if 16 * int(sads.sum()) <= REPEAT_THRESH * count:
            flags |= 8
    return hist, sads, static, flags, diff


def expected_regions(plane, hist, sads, static, flags, diff):
    plane_h, plane_w = plane.shape
    rows, cols = sads.shape
    luma = np.zeros((plane_h, round64(plane_w)), dtype=np.uint8)
    luma[:, :plane_w] = plane
    words = (sads & 0x3FFF) | (static.astype(np.int64) << 15)
    bstat = np.zeros((rows, round64(2 * cols) // 2), dtype="<u2")
    bstat[:, :cols] = words
    smap = np.zeros((rows, 64), dtype=np.uint8)
    for bx in range(cols):
        smap[:, bx // 8] |= (static[:, bx].astype(np.uint8) << (bx % 8))
    frec = np.zeros(32, dtype="<u4")
    frec[0:4] = (flags, int(sads.sum()), int(static.sum()), diff)
    frec[16:32] = hist
    return {
        "luma": luma.tobytes(),
        "bstat": bstat.tobytes(),
        "smap": smap.tobytes(),
        "frec": frec.tobytes(),
    }


def blend(words_a, words_b, phase):
    weight = (phase + 128) >> 8
    out = 0
    for shift, a, b in zip((20, 10, 0), channels(words_a), channels(words_b)):
        value = (a.astype(np.int64) * (256 - weight) + b.astype(np.int64) * weight + 128) >> 8
        out = out | (value << shift)
    return out.astype(np.uint32)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("sequence", help="sequence folder from fst_seqgen.py")
    parser.add_argument("rate", type=int)
    parser.add_argument("dump", help="dump folder of fst_run")
    args = parser.parse_args()

    info = read_sequence(args.sequence, args.rate)
    width, height = info["width"], info["height"]
    frames = [load(os.path.join(args.sequence, f"f120_{k:03d}.raw"), width, height)
              for k in info["frames"]]
    passed = failed = 0

    prev = None
    statics = []
    for index, words in enumerate(frames):
        plane = luma_plane(words & 0x3FFFFFFF)
        hist, sads, static, flags, diff = statistics(plane, prev)
        statics.append(static)
        for name, data in expected_regions(plane, hist, sads, static, flags, diff).items():
            with open(os.path.join(args.dump, f"in{index:03d}_{name}.bin"), "rb") as handle:
                got = handle.read()
            if got == data:
                passed += 1
            else:
                failed += 1
                print(f"frame {index} {name}: model differs")
        prev = (plane, hist)

    with open(os.path.join(args.dump, "records.txt"), encoding="ascii") as handle:
        records = [[int(v) for v in line.split()] for line in handle]
    for number, seq_a, seq_b, phase, flags in records:
        got = load(os.path.join(args.dump, f"out{number:03d}.raw"), width, height)
        # A LONE frame, a scene cut and a pair at phase 0 are copies. Otherwise a block
        # that is static in B's statistics is copied from A, with the power defaults.
        if flags & 1 or (flags & CUT and phase < 32768) or phase == 0:
            want = frames[seq_a]
        elif flags & CUT:
            want = frames[seq_b]
        else:
            want = blend(frames[seq_a], frames[seq_b], phase)
            copy = np.repeat(np.repeat(statics[seq_b], 16, axis=0), 16, axis=1)
            copy = copy[:height, :width]
            want = np.where(copy, frames[seq_a], want)
        if np.array_equal(got, want & 0x3FFFFFFF):
            passed += 1
        else:
            failed += 1
            print(f"output {number}: model differs")

    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
