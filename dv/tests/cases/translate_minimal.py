#!/usr/bin/env python3
"""Minimal textured frames under a known translation."""

import argparse
import os
import sys

import numpy as np

SMALL_SIZES = [(64, 48), (66, 34), (32, 32), (128, 96), (200, 96)]
FULL_SIZES = [(1920, 1080)]


def texture(width, height, shift_x, shift_y, seed):
    rng = np.random.default_rng(seed)
    ys, xs = np.mgrid[0:height, 0:width].astype(np.float64)
    xs -= shift_x
    ys -= shift_y
    image = np.zeros((height, width))
    bound = 0.0

    # Add sinusoids from coarse to fine, so every level has texture and shifts stay exact
    for period in (96.0, 48.0, 24.0, 12.0, 7.0, 5.0):
        for _ in range(3):
            bound += period ** 0.5
            angle = rng.uniform(0.0, np.pi)
            phase = rng.uniform(0.0, 2.0 * np.pi)
            freq = 2.0 * np.pi / period
            image += np.sin(freq * (np.cos(angle) * xs + np.sin(angle) * ys) + phase) * (period ** 0.5)

    # Scale by the amplitude bound, not the frame's own range, so frames stay shifted copies
    image = 0.5 + image / (2.0 * bound)
    return np.rint(48.0 + image * 927.0).astype(np.uint16)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--full", action="store_true", help="also write 1920x1080 frames")
    parser.add_argument("--frames", type=int, default=3)
    parser.add_argument("--dx", type=float, default=1.25, help="shift per frame, pixels")
    parser.add_argument("--dy", type=float, default=-0.5, help="shift per frame, pixels")
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    sizes = SMALL_SIZES + (FULL_SIZES if args.full else [])
    written = 0
    for width, height in sizes:
        for frame in range(args.frames):
            # Write frame k moved by k * (dx, dy), raw little-endian uint16 without padding
            pixels = texture(width, height, frame * args.dx, frame * args.dy, args.seed)
            path = os.path.join(args.out, f"tex_{width}x{height}_f{frame}.raw")
            pixels.astype("<u2").tofile(path)
            written += 1
            print(f"translate_minimal: {path} shift ({frame * args.dx}, {frame * args.dy})")
    print(f"translate_minimal: {written} frames written")
    return 0


if __name__ == "__main__":
    sys.exit(main())
