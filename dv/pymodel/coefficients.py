#!/usr/bin/env python3
"""Derive the default filter coefficients and check the register reset values."""

import pathlib
import re
import sys

import numpy as np

SAMPLES = 4096
COEF_ONE = 1 << 14
KERNEL_SUM = 256


def derivative_pair():
    """Matched three-tap prefilter and derivative, as in Simoncelli's design method.

    The derivative of the prefiltered signal, j w P(w), is fitted to the
    derivative filter D(w) by least squares over (0, pi], weighted by 1/w,
    with the prefilter's DC gain held at one. Unknowns are p0, p1 and d1 of
    P(w) = p0 + 2 p1 cos w and D(w) = 2 j d1 sin w.
    """
    w = (np.arange(SAMPLES) + 0.5) * np.pi / SAMPLES
    weight = np.sqrt(1.0 / w)
    rows = np.stack([w, 2.0 * w * np.cos(w), -2.0 * np.sin(w)], axis=1) * weight[:, None]
    gram = rows.T @ rows
    dc = np.array([1.0, 2.0, 0.0])
    x = np.linalg.solve(gram, dc)
    return x / (dc @ x)


def gaussian_kernel(sigma=1.0):
    """Sampled Gaussian, five taps, scaled to 256 with the centre taking the remainder."""
    taps = np.exp(-0.5 * (np.arange(-2, 3) / sigma) ** 2)
    taps = taps / taps.sum() * KERNEL_SUM
    k1 = int(np.floor(taps[1] + 0.5))
    k2 = int(np.floor(taps[0] + 0.5))
    return KERNEL_SUM - 2 * k1 - 2 * k2, k1, k2


def reset_values(defs):
    """Read the reset values of the coefficient registers from the shared definitions."""
    text = defs.read_text()
    kernel = re.search(r"RTM_RST_PYR_KERNEL = \{8'd(\d+), 8'd(\d+), 7'd0, 9'd(\d+)\}", text)
    prefilter = re.search(r"RTM_RST_PREFILTER = \{16'd(\d+), 16'd(\d+)\}", text)
    deriv = re.search(r"RTM_RST_DERIV = 32'd(\d+)", text)
    if not (kernel and prefilter and deriv):
        raise SystemExit("coefficient reset values not found in the shared definitions")
    return {
        "k0": int(kernel.group(3)), "k1": int(kernel.group(2)), "k2": int(kernel.group(1)),
        "p0": int(prefilter.group(2)), "p1": int(prefilter.group(1)), "d1": int(deriv.group(1)),
    }


def main():
    defs = pathlib.Path(__file__).resolve().parents[2] / "rtl" / "rtm_defs.vh"
    p0, p1, d1 = derivative_pair()
    print(f"prefilter p = [{p1:.6f}, {p0:.6f}, {p1:.6f}], derivative d = [{-d1:.6f}, 0, {d1:.6f}]")
    q_p1 = int(np.floor(p1 * COEF_ONE + 0.5))
    derived = {
        "p0": COEF_ONE - 2 * q_p1, "p1": q_p1, "d1": int(np.floor(d1 * COEF_ONE + 0.5)),
    }
    k0, k1, k2 = gaussian_kernel()
    derived.update({"k0": k0, "k1": k1, "k2": k2})
    expect = reset_values(defs)
    passed = failed = 0
    for name, value in derived.items():
        ok = expect[name] == value
        passed += ok
        failed += not ok
        print(f"{name}: derived {value}, reset value {expect[name]} {'ok' if ok else 'MISMATCH'}")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
