#!/usr/bin/env python3
"""Textured test sequences with known motion."""

import argparse
import json
import pathlib

import numpy as np

MAX_LUMA = 1023


def texture(seed, waves=64):
    """Return a band-limited texture function f(x, y) built from plane waves."""
    rng = np.random.default_rng(seed)
    # Log-uniform wave numbers with amplitude falling as 1/f, as in natural scenes
    freq = np.exp(rng.uniform(np.log(0.004), np.log(0.6), waves))
    angle = rng.uniform(0.0, np.pi, waves)
    phase = rng.uniform(0.0, 2.0 * np.pi, waves)
    amp = rng.uniform(0.5, 1.0, waves) * np.sqrt(0.02 / freq) / np.sqrt(waves)
    kx = freq * np.cos(angle)
    ky = freq * np.sin(angle)

    def f(x, y):
        out = np.zeros(np.broadcast(x, y).shape)
        for i in range(waves):
            out += amp[i] * np.sin(kx[i] * x + ky[i] * y + phase[i])
        return out

    return f


def motion_field(kind, width, height, params):
    """Return the backward map and the true forward flow at level 0."""
    y, x = np.mgrid[0:height, 0:width].astype(np.float64)
    cx = (width - 1) / 2.0
    cy = (height - 1) / 2.0
    if kind == "translate":
        tx, ty = params["tx"], params["ty"]
        src_x, src_y = x - tx, y - ty
        flow_u = np.full_like(x, tx)
        flow_v = np.full_like(y, ty)
    elif kind == "zoom":
        s = params["scale"]
        src_x = (x - cx) / s + cx
        src_y = (y - cy) / s + cy
        flow_u = (s - 1.0) * (x - cx)
        flow_v = (s - 1.0) * (y - cy)
    elif kind == "rotate":
        a = np.deg2rad(params["degrees"])
        c, s = np.cos(a), np.sin(a)
        # Frame 1 shows frame 0 rotated by a about the centre
        src_x = c * (x - cx) + s * (y - cy) + cx
        src_y = -s * (x - cx) + c * (y - cy) + cy
        flow_u = c * (x - cx) - s * (y - cy) + cx - x
        flow_v = s * (x - cx) + c * (y - cy) + cy - y
    else:
        raise ValueError(kind)
    return src_x, src_y, flow_u, flow_v


def render(f, x, y, noise, rng, norm):
    """Sample the texture, add noise and quantise to 10 bits."""
    mean, scale = norm
    img = 512.0 + scale * (f(x, y) - mean)
    if noise > 0:
        img = img + rng.normal(0.0, noise, img.shape)
    return np.clip(np.rint(img), 0, MAX_LUMA).astype(np.uint16)


def make_case(out_dir, name, kind, params, width, height, noise, seed):
    """Write frame0, frame1 and the true flow of one case."""
    f = texture(seed)
    rng = np.random.default_rng(seed + 1)
    y, x = np.mgrid[0:height, 0:width].astype(np.float64)
    src_x, src_y, flow_u, flow_v = motion_field(kind, width, height, params)
    # Scale both frames alike to a standard deviation of 120 levels
    raw = f(x, y)
    norm = (float(raw.mean()), 120.0 / float(raw.std()))
    frame0 = render(f, x, y, noise, rng, norm)
    frame1 = render(f, src_x, src_y, noise, rng, norm)
    case = pathlib.Path(out_dir) / name
    case.mkdir(parents=True, exist_ok=True)
    frame0.astype("<u2").tofile(case / "frame0.raw")
    frame1.astype("<u2").tofile(case / "frame1.raw")
    np.stack([flow_u, flow_v]).astype("<f8").tofile(case / "flow0.raw")
    meta = {
        "width": width,
        "height": height,
        "kind": kind,
        "params": params,
        "noise": noise,
        "seed": seed,
    }
    (case / "meta.json").write_text(json.dumps(meta, indent=1) + "\n")
    print(f"case {name}: {kind} {params} {width}x{height} noise {noise}")


# Translations are given in level-1 pixels, twice that at level 0
SUITE = [
    ("tr_0p5", "translate", {"tx": 1.0, "ty": 0.5}),
    ("tr_3", "translate", {"tx": 6.0, "ty": -4.0}),
    ("tr_8", "translate", {"tx": -16.0, "ty": 6.0}),
    ("tr_16", "translate", {"tx": 32.0, "ty": -12.0}),
    ("tr_24", "translate", {"tx": 48.0, "ty": 0.0}),
    ("tr_24d", "translate", {"tx": -34.0, "ty": 34.0}),
    ("zoom", "zoom", {"scale": 1.03}),
    ("rotate", "rotate", {"degrees": 2.0}),
]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--width", type=int, default=256)
    parser.add_argument("--height", type=int, default=192)
    parser.add_argument("--noise", type=float, default=2.0)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--only", default="")
    args = parser.parse_args()
    for index, (name, kind, params) in enumerate(SUITE):
        if args.only and name not in args.only.split(","):
            continue
        make_case(args.out, name, kind, params, args.width, args.height, args.noise,
                  args.seed + 10 * index)


if __name__ == "__main__":
    main()
