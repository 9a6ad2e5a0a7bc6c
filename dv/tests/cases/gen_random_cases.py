#!/usr/bin/env python3
"""Noisy textured sequences for the random top-level tests."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from gen_cases import motion_field, render, texture  # noqa: E402

# Sizes the random job class draws from; keep in step with rtm_job_random
SIZES = [(7, 7), (13, 15), (27, 25), (49, 51), (66, 34), (101, 75), (128, 96), (190, 142)]

# Motion between consecutive frames at level 0. The vertical shift of "lift"
# is 40 rows at level 1, past the 32 rows of the warp line cache window, so
# that the clamped count is not zero on the taller pictures.
MOTIONS = [
    ("translate", "translate", {"tx": 2.5, "ty": -1.5}),
    ("zoom", "zoom", {"scale": 1.03}),
    ("rotate", "rotate", {"degrees": 2.0}),
    ("lift", "translate", {"tx": 0.0, "ty": 80.0}),
]


def frame_params(kind, params, frame):
    """Return the motion from frame 0 to the given frame."""
    if kind == "translate":
        return {"tx": params["tx"] * frame, "ty": params["ty"] * frame}
    if kind == "zoom":
        return {"scale": params["scale"] ** frame}
    return {"degrees": params["degrees"] * frame}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--frames", type=int, default=3)
    parser.add_argument("--noise", type=float, default=2.0)
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    written = 0
    for index, (name, kind, params) in enumerate(MOTIONS):
        for width, height in SIZES:
            # Normalise every frame of a sequence alike, from frame 0
            seed = args.seed + 10 * index
            f = texture(seed)
            rng = np.random.default_rng(seed + 1)
            y, x = np.mgrid[0:height, 0:width].astype(np.float64)
            raw = f(x, y)
            norm = (float(raw.mean()), 120.0 / max(float(raw.std()), 1e-9))
            for frame in range(args.frames):
                src_x, src_y, _, _ = motion_field(kind, width, height, frame_params(kind, params, frame))
                pixels = render(f, src_x, src_y, args.noise, rng, norm)
                path = out / f"{name}_{width}x{height}_f{frame}.raw"
                pixels.astype("<u2").tofile(path)
                written += 1
            print(f"gen_random_cases: {name} {params} {width}x{height}, {args.frames} frames")
    print(f"gen_random_cases: {written} frames written to {out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
