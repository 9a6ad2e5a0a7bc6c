#!/usr/bin/env python3
"""Frames for the directed top-level tests: flat patches, zoom, noise and odd sizes."""

import argparse
import os
import sys

import numpy as np

# Textured sequences, one per size, shifted by (1.25, -0.5) pixels a frame
TEXTURE_SIZES = [(960, 540), (194, 40), (166, 56), (344, 56), (322, 40)]

# The smallest legal sizes of one to four levels and odd sizes near them, for
# the sweep of pass lengths, narrow striped sizes for the striped build, and
# the widest inputs of 240-pixel lines
SWEEP_SIZES = [
    (7, 7), (8, 7), (7, 12), (11, 9), (40, 7), (7, 40),
    (13, 13), (16, 14), (17, 15), (19, 20), (20, 13),
    (25, 25), (27, 29), (31, 26),
    (49, 49), (51, 55), (55, 50), (101, 75),
    (81, 7), (97, 13), (163, 25),
    (13, 200), (61, 120), (81, 100),
    (477, 9), (478, 10), (479, 9), (480, 9), (480, 10), (480, 14), (479, 14),
]

# Sizes around the fit of levels 3 and 4 in a 32 KiB scratchpad
SPAD_SIZES = [(480, 280), (480, 281), (200, 150)]

# Two-chain builds: level-1 column ranges of unequal width that lag by part of
# a row, the full-width deadline sweep, the pair's limit of 16 columns and one
# past it, and stripes divided between the chains
CHAIN_SIZES = [
    (200, 96), (330, 96), (600, 100), (1000, 100),
    (1920, 96),
    (32, 40), (31, 40), (33, 40),
    (400, 40), (328, 40),
]
# Pictures as tall as SIZE.HEIGHT holds, of one and two levels, in noise
TALL_SIZES = [(7, 4095), (7, 4094), (13, 4095), (13, 4094)]
FLAT_SIZE = (128, 96)
CONST_SIZE = (64, 48)
ZOOM_SIZE = (128, 96)
NOISE_SIZE = (128, 192)
FRAMES = 3


def texture(xs, ys, seed):
    rng = np.random.default_rng(seed)
    image = np.zeros(np.broadcast(xs, ys).shape)
    bound = 0.0
    for period in (80.0, 40.0, 20.0, 11.0, 6.0):
        for _ in range(3):
            bound += period ** 0.5
            angle = rng.uniform(0.0, np.pi)
            phase = rng.uniform(0.0, 2.0 * np.pi)
            freq = 2.0 * np.pi / period
            image += np.sin(freq * (np.cos(angle) * xs + np.sin(angle) * ys) + phase) * period ** 0.5
    return 0.5 + image / (2.0 * bound)


def to_luma(image):
    return np.clip(np.rint(40.0 + image * 940.0), 0, 1023).astype("<u2")


def grid(width, height):
    ys, xs = np.mgrid[0:height, 0:width].astype(np.float64)
    return xs, ys


def shifted(width, height, frame, seed):
    xs, ys = grid(width, height)
    return to_luma(texture(xs - 1.25 * frame, ys + 0.5 * frame, seed))


def flat_patches(width, height, frame, seed):
    # Cover the same rectangles with one level in every frame, so their gradients vanish at every level
    pixels = shifted(width, height, frame, seed)
    pixels[16:80, 24:88] = 500
    pixels[0:40, width - 40:width] = 900
    pixels[height - 24:height, 0:48] = 60
    return pixels


def zoom(width, height, frame, seed):
    # Scale about the centre by 6 % a frame, so the flow points out of every border
    xs, ys = grid(width, height)
    cx, cy = (width - 1) / 2.0, (height - 1) / 2.0
    scale = 1.06 ** frame
    return to_luma(texture(cx + (xs - cx) / scale, cy + (ys - cy) / scale, seed))


def noise(width, height, frame, seed):
    # Draw unrelated frames, so that a small alpha gives flow far beyond the cache window
    rng = np.random.default_rng(seed * 100 + frame)
    return rng.integers(0, 1024, size=(height, width)).astype("<u2")


def write(out, name, width, height, frame, pixels):
    path = os.path.join(out, f"{name}_{width}x{height}_f{frame}.raw")
    pixels.astype("<u2").tofile(path)
    print(f"directed_cases: wrote {path}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    count = 0
    for frame in range(FRAMES):
        for width, height in TEXTURE_SIZES + SWEEP_SIZES + SPAD_SIZES + CHAIN_SIZES:
            write(args.out, "dtex", width, height, frame, shifted(width, height, frame, args.seed))
            count += 1
        write(args.out, "flat", *FLAT_SIZE, frame, flat_patches(*FLAT_SIZE, frame, args.seed))
        write(args.out, "const", *CONST_SIZE, frame, np.full(CONST_SIZE[::-1], 517, dtype="<u2"))
        write(args.out, "zoom", *ZOOM_SIZE, frame, zoom(*ZOOM_SIZE, frame, args.seed))
        write(args.out, "noise", *NOISE_SIZE, frame, noise(*NOISE_SIZE, frame, args.seed))
        count += 4
        for width, height in TALL_SIZES:
            write(args.out, "noise", width, height, frame, noise(width, height, frame, args.seed))
            count += 1
    print(f"directed_cases: {count} frames written")
    return 0


if __name__ == "__main__":
    sys.exit(main())
