#!/usr/bin/env python3
"""Word-length study: narrow each variable of the double model and compare."""

import argparse
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import rtm_double as model  # noqa: E402

# Candidate formats per variable: (label, total bits, fraction bits)
CANDIDATES = {
    "luma": [("Q10.2", 12, 2), ("Q10.6", 16, 6), ("Q10.14", 24, 14)],
    "grad": [("Q10.1", 12, 1), ("Q10.5", 16, 5), ("Q10.13", 24, 13)],
    "recip": [("m7", 8, 7), ("m11", 12, 11), ("m19", 20, 19)],
    "du": [("Q4.7", 12, 7), ("Q4.11", 16, 11), ("Q4.19", 24, 19)],
    "step": [("Q3.12", 16, 12), ("Q3.20", 24, 20)],
    "flow": [("Q9.2", 12, 2), ("Q9.6", 16, 6), ("Q9.14", 24, 14)],
}
CHOSEN = {"luma": 6, "grad": 5, "recip": 11, "du": 11, "step": 20, "flow": 6}


def quant(x, frac):
    """Round to a multiple of 2^-frac, half up."""
    if frac is None:
        return x
    scale = float(1 << frac)
    return np.floor(x * scale + 0.5) / scale


def quant_rel(x, mant):
    """Round to mant fraction bits relative to the leading one."""
    if mant is None:
        return x
    exp = np.floor(np.log2(np.maximum(np.abs(x), 1e-300)))
    scale = np.power(2.0, mant - exp)
    return np.floor(x * scale + 0.5) / scale


def run_quantized(prev0, cur0, levels, caps, stages, fmt, tol):
    """The double model with chosen variables rounded; returns flow and iterations used."""
    cfg = dict(model.DEFAULTS)
    pyr_prev = [quant(p, fmt.get("luma")) for p in model.pyramid(prev0, levels, cfg)]
    pyr_cur = [quant(p, fmt.get("luma")) for p in model.pyramid(cur0, levels, cfg)]
    flow = None
    converge_at = None
    for level in range(levels, 0, -1):
        h, w = pyr_prev[level].shape
        up = np.zeros((2, h, w)) if flow is None else quant(model.upsample(flow, w, h), fmt.get("flow"))
        ip = quant(model.warp(pyr_cur[level], up, 1.0), fmt.get("luma"))
        ix, iy, it = (quant(g, fmt.get("grad")) for g in model.gradients(pyr_prev[level], ip, None, cfg))
        r = quant_rel(1.0 / (cfg["alpha2"] + ix * ix + iy * iy), fmt.get("recip"))
        u = np.zeros((h, w))
        v = np.zeros((h, w))
        for n in range(caps[level - 1] * stages):
            au = quant(model.neighbour_average(u), fmt.get("du"))
            av = quant(model.neighbour_average(v), fmt.get("du"))
            t = quant((ix * au + iy * av + it) * r, fmt.get("step"))
            nu = quant(au - ix * t, fmt.get("du"))
            nv = quant(av - iy * t, fmt.get("du"))
            change = float(np.mean(np.abs(nu - u) + np.abs(nv - v)))
            u, v = nu, nv
            if level == 1 and converge_at is None and change < tol:
                converge_at = n + 1
        flow = quant(up + np.stack([quant(u, fmt.get("flow")), quant(v, fmt.get("flow"))]),
                     fmt.get("flow"))
    return model.median3(flow), converge_at


def load_case(path):
    meta = json.loads((path / "meta.json").read_text())
    w, h = meta["width"], meta["height"]
    f0 = np.fromfile(path / "frame0.raw", "<u2").reshape(h, w)
    f1 = np.fromfile(path / "frame1.raw", "<u2").reshape(h, w)
    truth = np.fromfile(path / "flow0.raw", "<f8").reshape(2, h, w)[:, ::2, ::2] / 2.0
    return f0, f1, truth


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--names", default="tr_3,tr_16,zoom")
    parser.add_argument("--levels", type=int, default=3)
    parser.add_argument("--caps", default="4,8,16,16")
    parser.add_argument("--stages", type=int, default=32)
    parser.add_argument("--tol", type=float, default=1e-4)
    args = parser.parse_args()
    caps = [int(c) for c in args.caps.split(",")]
    cases = [load_case(pathlib.Path(args.cases) / n) for n in args.names.split(",")]

    def evaluate(fmt):
        errors, iters = [], []
        for f0, f1, truth in cases:
            flow, at = run_quantized(f0, f1, args.levels, caps, args.stages, fmt, args.tol)
            errors.append(model.mean_angular_error(flow, truth, 4))
            iters.append(at if at is not None else caps[0] * args.stages)
        return float(np.mean(errors)), float(np.mean(iters))

    print("Evaluating the double-precision reference")
    base_mae, base_iter = evaluate({})
    print(f"double: MAE {base_mae:.3f} deg, level-1 iterations to converge {base_iter:.0f}")
    print()
    print(f"{'variable':8} {'format':8} {'bits':>4} {'MAE':>8} {'dMAE':>7} {'iters':>6}")
    failures = 0
    for var, options in CANDIDATES.items():
        for label, bits, frac in options:
            mae, it = evaluate({var: frac})
            mark = "chosen" if frac == CHOSEN[var] else ""
            print(f"{var:8} {label:8} {bits:4d} {mae:8.3f} {mae - base_mae:+7.3f} {it:6.0f} {mark}",
                  flush=True)
    mae, it = evaluate(CHOSEN)
    print()
    print(f"all chosen formats: MAE {mae:.3f} deg ({mae - base_mae:+.3f}), iterations {it:.0f}")
    ok = abs(mae - base_mae) <= 0.5
    failures += 0 if ok else 1
    print(f"{1 - failures} passed, {failures} failed")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
