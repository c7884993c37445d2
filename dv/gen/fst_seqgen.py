#!/usr/bin/env python3
"""Renders the test sequences into raw frames in the block's DRAM pixel format."""

import argparse
import os
import shutil
import subprocess
import sys
import zlib

import numpy as np

SUPERSAMPLE = 4
TICKS_120HZ = 750
RATES = (24, 60)
DEFAULT_LIST = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases",
                            "sequences.list")


def parse_list(path):
    cases = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            line = line.split("#", 1)[0].split()
            if not line:
                continue
            name, source, motion_x, motion_y, size, frames = line[:6]
            width, height = (int(v) for v in size.split("x"))
            cases.append({
                "name": name,
                "source": source,
                "motion": (float(motion_x), float(motion_y)),
                "width": width,
                "height": height,
                "frames": int(frames),
                "supersample": int(line[6]) if len(line) > 6 else SUPERSAMPLE,
            })
    return cases


def to_ss(value, what, ss=SUPERSAMPLE):
    scaled = value * ss
    if abs(scaled - round(scaled)) > 1e-9:
        sys.exit(f"{what} {value} is not a multiple of 1/{ss} pixel")
    return int(round(scaled))


def box_down(image, ss=SUPERSAMPLE):
    if ss == 1:
        return image
    rows = sum(image[k::ss] for k in range(ss))
    return sum(rows[:, k::ss] for k in range(ss)) / (ss * ss)


def pack(rgb10):
    """10-bit R, G, B planes to little-endian words, R in 29:20, G in 19:10, B in 9:0."""
    rgb = np.clip(np.rint(rgb10), 0, 1023).astype(np.uint32)
    words = (rgb[..., 0] << 20) | (rgb[..., 1] << 10) | rgb[..., 2]
    return words.astype("<u4")


# ffmpeg sources
def ffmpeg_still(source, width, height, ss=SUPERSAMPLE):
    if shutil.which("ffmpeg") is None:
        sys.exit("ffmpeg not found (Debian package ffmpeg)")
    if source == "testsrc2":
        # testsrc2 scales its pattern with the size, so it is drawn at output scale and zoomed
        graph = (f"testsrc2=size={width // ss}x{height // ss}:rate=1,"
                 f"scale={width}:{height}:flags=bicubic")
    else:
        graph = (f"mandelbrot=size={width}x{height}:rate=1:maxiter=160:start_scale=0.6:"
                 "start_x=-0.7436438870371587:start_y=-0.1318259042053120")
    command = ["ffmpeg", "-loglevel", "error", "-f", "lavfi", "-i", graph, "-frames:v", "1",
               "-f", "rawvideo", "-pix_fmt", "rgb48le", "-"]
    data = subprocess.run(command, check=True, stdout=subprocess.PIPE).stdout
    image = np.frombuffer(data, dtype="<u2").reshape(height, width, 3).astype(np.float32)
    return image * (1023.0 / 65535.0)


def pan_span(motion, count, ss=SUPERSAMPLE):
    """Window offset of the first frame, extra source size and window step, in supersampled
    pixels. The window moves against the motion, so the content moves with it."""
    step = -to_ss(motion, "motion", ss)
    travel = step * (count - 1)
    return (-travel if travel < 0 else 0), abs(travel), step


def render_pan(case):
    width, height, count = case["width"], case["height"], case["frames"]
    ss = case["supersample"]
    start_x, extra_x, step_x = pan_span(case["motion"][0], count, ss)
    start_y, extra_y, step_y = pan_span(case["motion"][1], count, ss)
    big_w = ss * width + extra_x
    big_h = ss * height + extra_y
    big_w += -big_w % ss
    big_h += -big_h % ss
    still = ffmpeg_still(case["source"], big_w, big_h, ss)
    frames = []
    for k in range(count):
        x = start_x + step_x * k
        y = start_y + step_y * k
        crop = still[y:y + ss * height, x:x + ss * width]
        frames.append(box_down(crop, ss))
    return frames


# Independent noise per frame, so the estimator finds unrelated vectors
def render_noise(case):
    width, height, count = case["width"], case["height"], case["frames"]
    rng = np.random.default_rng(zlib.crc32(case["name"].encode()))
    return [rng.uniform(0, 1023, (height, width, 3)).astype(np.float32) for _ in range(count)]


# NumPy sprites
def smooth_noise(rng, height, width, cell):
    coarse = rng.random((height // cell + 2, width // cell + 2, 3), dtype=np.float32)

    # separable bilinear zoom, columns first while the array is small
    xs = np.arange(width, dtype=np.float32) / cell
    x0 = xs.astype(int)
    fx = (xs - x0)[None, :, None]
    rows = coarse[:, x0] * (1 - fx) + coarse[:, x0 + 1] * fx
    ys = np.arange(height, dtype=np.float32) / cell
    y0 = ys.astype(int)
    fy = (ys - y0)[:, None, None]
    return rows[y0] * (1 - fy) + rows[y0 + 1] * fy


def texture(rng, height, width, tint=(1.0, 1.0, 1.0), cell=8, ss=SUPERSAMPLE):
    yy = np.arange(height, dtype=np.float32)[:, None]
    xx = np.arange(width, dtype=np.float32)[None, :]
    image = 0.45 * smooth_noise(rng, height, width, cell * ss)
    image += 0.25 * smooth_noise(rng, height, width, 2 * ss)
    for _ in range(2):
        angle = rng.uniform(0, np.pi)
        period = rng.uniform(6, 30) * ss
        scale = np.float32(2 * np.pi / period)
        phase = xx * np.float32(np.cos(angle) * scale) + yy * np.float32(np.sin(angle) * scale)
        image += (0.05 * np.sin(phase))[..., None] * rng.uniform(0.3, 1.0, 3).astype(np.float32)
    image -= image.min()
    image /= image.max()
    return 40.0 + 940.0 * image * np.asarray(tint, dtype=np.float32)


def sprite_mask(shape, height, width):
    yy, xx = np.mgrid[0:height, 0:width].astype(np.float32)
    if shape == "disc":
        cy, cx = (height - 1) / 2, (width - 1) / 2
        return ((yy - cy) / (height / 2)) ** 2 + ((xx - cx) / (width / 2)) ** 2 <= 1.0
    radius = min(height, width) / 4
    dy = np.maximum(np.abs(yy - (height - 1) / 2) - (height / 2 - radius), 0)
    dx = np.maximum(np.abs(xx - (width - 1) / 2) - (width / 2 - radius), 0)
    return dy * dy + dx * dx <= radius * radius


def render_sprites(case):
    width, height, count = case["width"], case["height"], case["frames"]
    ss = case["supersample"]
    rng = np.random.default_rng(zlib.crc32(case["name"].encode()))
    background_motion = case["motion"]
    start_x, extra_x, step_x = pan_span(background_motion[0], count, ss)
    start_y, extra_y, step_y = pan_span(background_motion[1], count, ss)
    background = texture(rng, ss * height + extra_y, ss * width + extra_x, (0.8, 0.8, 0.8), 16,
                         ss)

    # back to front: each later sprite occludes the earlier ones
    sprites = []
    layout = (("rect", 0.45, 0.30, 0.10, 0.25, 3.5, 0.75, (1.0, 0.55, 0.35), 4),
              ("disc", 0.30, 0.30, 0.65, 0.45, -2.75, -0.5, (0.35, 0.6, 1.0), 3),
              ("disc", 0.22, 0.22, 0.30, 0.60, 1.5, -1.25, (0.9, 1.0, 0.4), 2))
    for shape, size_h, size_w, pos_x, pos_y, vel_x, vel_y, tint, cell in layout:
        sprite_h = ss * int(size_h * height)
        sprite_w = ss * int(size_w * height)
        sprites.append({
            "mask": sprite_mask(shape, sprite_h, sprite_w),
            "pixels": texture(rng, sprite_h, sprite_w, tint, cell, ss),
            "x": to_ss(round(pos_x * width), "position", ss),
            "y": to_ss(round(pos_y * height), "position", ss),
            "vx": vel_x * ss,
            "vy": vel_y * ss,
        })

    # Sprite positions are rounded to the supersampled grid, exact at the default supersampling
    frames = []
    for k in range(count):
        x = start_x + step_x * k
        y = start_y + step_y * k
        canvas = background[y:y + ss * height, x:x + ss * width].copy()
        for sprite in sprites:
            place_sprite(canvas, sprite, sprite["x"] + int(round(sprite["vx"] * k)),
                         sprite["y"] + int(round(sprite["vy"] * k)))
        frames.append(box_down(canvas, ss))
    return frames


def place_sprite(canvas, sprite, x, y):
    height, width = sprite["mask"].shape
    top, left = max(y, 0), max(x, 0)
    bottom, right = min(y + height, canvas.shape[0]), min(x + width, canvas.shape[1])
    if top >= bottom or left >= right:
        return
    mask = sprite["mask"][top - y:bottom - y, left - x:right - x]
    region = canvas[top:bottom, left:right]
    region[mask] = sprite["pixels"][top - y:bottom - y, left - x:right - x][mask]


# Output
def write_case(case, frames, out_dir, hex_too):
    folder = os.path.join(out_dir, case["name"])
    os.makedirs(folder, exist_ok=True)
    for k, frame in enumerate(frames):
        words = pack(frame)
        words.tofile(os.path.join(folder, f"f120_{k:03d}.raw"))
        if hex_too:
            np.savetxt(os.path.join(folder, f"f120_{k:03d}.hex"), words.reshape(-1), fmt="%08x")
    lines = [
        f"name {case['name']}",
        f"source {case['source']}",
        f"width {case['width']}",
        f"height {case['height']}",
        f"motion {case['motion'][0]} {case['motion'][1]}",
        f"frames120 {len(frames)}",
        f"ticks_per_frame {TICKS_120HZ}",
    ]
    for rate in RATES:
        step = 120 // rate
        kept = " ".join(str(k) for k in range(0, len(frames), step))
        lines.append(f"rate {rate} period {90000 // rate} frames {kept}")
    with open(os.path.join(folder, "sequence.txt"), "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


# Reference interpolation
def luma10(rgb10):
    rgb = np.clip(np.rint(rgb10), 0, 1023).astype(np.int64)
    return (77 * rgb[..., 0] + 150 * rgb[..., 1] + 29 * rgb[..., 2] + 128) >> 8


def minterpolate(case, frames, out_dir):
    """Luma PSNR of ffmpeg minterpolate (mci) on the held-out 120 Hz frames."""
    width, height = case["width"], case["height"]
    folder = os.path.join(out_dir, case["name"])
    for rate in RATES:
        step = 120 // rate
        kept = list(range(0, len(frames), step))
        source = b"".join((np.clip(np.rint(frames[k]), 0, 1023).astype("<u2") << 6).tobytes()
                          for k in kept)
        command = ["ffmpeg", "-loglevel", "error", "-f", "rawvideo", "-pix_fmt", "rgb48le",
                   "-s", f"{width}x{height}", "-r", str(rate), "-i", "-", "-vf",
                   "minterpolate=fps=120:mi_mode=mci", "-f", "rawvideo", "-pix_fmt", "rgb48le",
                   "-"]
        data = subprocess.run(command, input=source, check=True, stdout=subprocess.PIPE).stdout
        made = np.frombuffer(data, dtype="<u2").reshape(-1, height, width, 3)
        lines = []
        scores = []
        for k in range(min(len(made), kept[-1] + 1)):
            if k % step == 0:
                continue
            error = luma10(made[k] / 64.0) - luma10(frames[k])
            mse = float(np.mean(error.astype(np.float64) ** 2))
            psnr = 10 * np.log10(1023.0 ** 2 / mse) if mse > 0 else 99.0
            scores.append(psnr)
            lines.append(f"{k} {psnr:.2f}")
        lines.append(f"mean {np.mean(scores):.2f}")
        with open(os.path.join(folder, f"minterpolate_{rate}.txt"), "w", encoding="ascii") as handle:
            handle.write("\n".join(lines) + "\n")
        print(f"{case['name']} {rate} Hz: minterpolate mean luma PSNR {np.mean(scores):.2f} dB")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out_dir", help="build folder to write the sequences into")
    parser.add_argument("--list", default=DEFAULT_LIST, help="sequence list")
    parser.add_argument("--only", action="append", help="render only these names")
    parser.add_argument("--hex", action="store_true", help="also write $readmemh files")
    parser.add_argument("--minterpolate", action="store_true",
                        help="also score ffmpeg minterpolate (mci) on the held-out frames")
    args = parser.parse_args()

    for case in parse_list(args.list):
        if args.only and case["name"] not in args.only:
            continue
        if case["source"] in ("testsrc2", "mandelbrot"):
            frames = render_pan(case)
        elif case["source"] == "sprites":
            frames = render_sprites(case)
        elif case["source"] == "noise":
            frames = render_noise(case)
        else:
            sys.exit(f"unknown source {case['source']}")
        write_case(case, frames, args.out_dir, args.hex)
        if args.minterpolate:
            minterpolate(case, frames, args.out_dir)
        print(f"{case['name']}: {len(frames)} frames of {case['width']}x{case['height']}")


if __name__ == "__main__":
    main()
