#!/usr/bin/env python3
"""Accuracy run: fixed-point model against the double-precision model."""

import argparse
import json
import pathlib
import subprocess
import sys
import tempfile

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import rtm_double as model  # noqa: E402

LIMIT_DEG = 0.5


def load_case(path):
    meta = json.loads((path / "meta.json").read_text())
    w, h = meta["width"], meta["height"]
    f0 = np.fromfile(path / "frame0.raw", "<u2").reshape(h, w)
    f1 = np.fromfile(path / "frame1.raw", "<u2").reshape(h, w)
    truth = np.fromfile(path / "flow0.raw", "<f8").reshape(2, h, w)[:, ::2, ::2] / 2.0
    return meta, f0, f1, truth


def run_fixed(binary, path, meta, levels, caps, stages):
    """Run the C++ fixed-point model and return the level-1 flow in pixels."""
    w1, h1 = model.level_size(meta["width"], meta["height"], 1)
    with tempfile.TemporaryDirectory() as tmp:
        out = pathlib.Path(tmp) / "flow.raw"
        cmd = [
            str(binary), "--width", str(meta["width"]), "--height", str(meta["height"]),
            "--levels", str(levels), "--caps", ",".join(str(c) for c in caps),
            "--stages", str(stages), "--prev", str(path / "frame0.raw"),
            "--cur", str(path / "frame1.raw"), "--flow", str(out),
        ]
        subprocess.run(cmd, check=True)
        words = np.fromfile(out, "<u4")
    if words.size != w1 * h1:
        raise RuntimeError(f"flow plane has {words.size} words, expected {w1 * h1}")
    words = words.reshape(h1, w1)
    u = (words & 0xFFFF).astype(np.uint16).view(np.int16).astype(np.float64) / 64.0
    v = (words >> 16).astype(np.uint16).view(np.int16).astype(np.float64) / 64.0
    return np.stack([u, v])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--model", required=True, help="fixed-point model binary")
    parser.add_argument("--names", default="")
    parser.add_argument("--levels", type=int, default=4)
    parser.add_argument("--caps", default="4,8,16,16")
    parser.add_argument("--stages", type=int, default=32)
    parser.add_argument("--margin", type=int, default=4)
    args = parser.parse_args()
    caps = [int(c) for c in args.caps.split(",")]
    root = pathlib.Path(args.cases)
    names = args.names.split(",") if args.names else sorted(p.name for p in root.iterdir() if p.is_dir())
    if not names:
        print("no cases found")
        sys.exit(1)

    passed = failed = 0
    print(f"{'case':10} {'double':>8} {'fixed':>8} {'diff':>7}  result")
    for name in names:
        meta, f0, f1, truth = load_case(root / name)
        flow_d = model.run_job(f0, f1, args.levels, caps, args.stages)
        flow_f = run_fixed(args.model, root / name, meta, args.levels, caps, args.stages)
        mae_d = model.mean_angular_error(flow_d, truth, args.margin)
        mae_f = model.mean_angular_error(flow_f, truth, args.margin)
        diff = mae_f - mae_d
        ok = abs(diff) <= LIMIT_DEG
        passed += ok
        failed += not ok
        print(f"{name:10} {mae_d:8.3f} {mae_f:8.3f} {diff:+7.3f}  {'pass' if ok else 'FAIL'}", flush=True)
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
