"""Double-precision model of the Rotuma-OFA algorithm."""

import numpy as np

DEFAULTS = {
    "k0": 102, "k1": 63, "k2": 14,
    "p0": 9014, "p1": 3685, "d1": 7395,
    "alpha2": 1600,
}


def clamp_index(i, n):
    return np.clip(i, 0, n - 1)


def level_size(width, height, level):
    for _ in range(level):
        width = (width + 1) >> 1
        height = (height + 1) >> 1
    return width, height


def pyr_down(img, k0, k1, k2):
    """Five-tap filter and 2:1 decimation with replicated borders."""
    h, w = img.shape
    taps = np.array([k2, k1, k0, k1, k2], dtype=np.float64) / 256.0
    xs = np.arange(0, w, 2)
    horiz = np.zeros((h, xs.size))
    for t, off in enumerate(range(-2, 3)):
        horiz += taps[t] * img[:, clamp_index(xs + off, w)]
    ys = np.arange(0, h, 2)
    out = np.zeros((ys.size, xs.size))
    for t, off in enumerate(range(-2, 3)):
        out += taps[t] * horiz[clamp_index(ys + off, h), :]
    return out


def pyramid(frame0, levels, cfg):
    """Levels 0 to levels of a level-0 frame, in 10-bit intensity units."""
    out = [frame0.astype(np.float64)]
    for _ in range(levels):
        out.append(pyr_down(out[-1], cfg["k0"], cfg["k1"], cfg["k2"]))
    return out


def upsample(coarse, w, h):
    """Twice the bilinear interpolation of the coarser flow at (x/2, y/2)."""
    hc, wc = coarse.shape[1:]
    x = np.arange(w)
    y = np.arange(h)
    xc = x >> 1
    yc = y >> 1
    xn = np.minimum(xc + 1, wc - 1)
    yn = np.minimum(yc + 1, hc - 1)
    fx = (x & 1) * 0.5
    fy = (y & 1) * 0.5
    a = coarse[:, yc[:, None], xc[None, :]]
    b = coarse[:, yc[:, None], xn[None, :]]
    c = coarse[:, yn[:, None], xc[None, :]]
    d = coarse[:, yn[:, None], xn[None, :]]
    fx = fx[None, None, :]
    fy = fy[None, :, None]
    interp = (1 - fx) * (1 - fy) * a + fx * (1 - fy) * b + (1 - fx) * fy * c + fx * fy * d
    return 2.0 * interp


def warp(frame, flow, sign):
    """Bilinear sample of frame at (x + sign*u, y + sign*v), clamped to the image."""
    h, w = frame.shape
    y, x = np.mgrid[0:h, 0:w].astype(np.float64)
    sx = np.clip(x + sign * flow[0], 0, w - 1)
    sy = np.clip(y + sign * flow[1], 0, h - 1)
    xi = np.floor(sx).astype(int)
    yi = np.floor(sy).astype(int)
    fx = sx - xi
    fy = sy - yi
    x1 = np.minimum(xi + 1, w - 1)
    y1 = np.minimum(yi + 1, h - 1)
    return ((1 - fx) * (1 - fy) * frame[yi, xi] + fx * (1 - fy) * frame[yi, x1] +
            (1 - fx) * fy * frame[y1, xi] + fx * fy * frame[y1, x1])


def filt3(img, c_lo, c_mid, c_hi, axis):
    """Three-tap filter along an axis with replicated borders."""
    n = img.shape[axis]
    idx = np.arange(n)
    lo = np.take(img, clamp_index(idx - 1, n), axis=axis)
    hi = np.take(img, clamp_index(idx + 1, n), axis=axis)
    return c_lo * lo + c_mid * img + c_hi * hi


def gradients(i0, ip, im, cfg):
    """Ix, Iy, It from two or three frames."""
    p0 = cfg["p0"] / 16384.0
    p1 = cfg["p1"] / 16384.0
    d1 = cfg["d1"] / 16384.0
    if im is None:
        a = 0.5 * (i0 + ip)
        t = ip - i0
    else:
        a = p1 * (im + ip) + p0 * i0
        t = d1 * (ip - im)
    pa = filt3(a, p1, p0, p1, 0)
    da = filt3(a, -d1, 0.0, d1, 0)
    pt = filt3(t, p1, p0, p1, 0)
    ix = filt3(pa, -d1, 0.0, d1, 1)
    iy = filt3(da, p1, p0, p1, 1)
    it = filt3(pt, p1, p0, p1, 1)
    return ix, iy, it


def neighbour_average(f):
    """(2 x four neighbours + four diagonals) / 12 with replicated borders."""
    h, w = f.shape
    yi = np.arange(h)
    xi = np.arange(w)
    up = clamp_index(yi - 1, h)
    dn = clamp_index(yi + 1, h)
    lf = clamp_index(xi - 1, w)
    rt = clamp_index(xi + 1, w)
    n4 = f[up, :] + f[dn, :] + f[:, lf] + f[:, rt]
    d4 = f[up][:, lf] + f[up][:, rt] + f[dn][:, lf] + f[dn][:, rt]
    return (2.0 * n4 + d4) / 12.0


def jacobi(du, ix, iy, it, alpha2, iterations):
    """Horn-Schunck iterations on the residual flow."""
    r = 1.0 / (alpha2 + ix * ix + iy * iy)
    u, v = du
    for _ in range(iterations):
        au = neighbour_average(u)
        av = neighbour_average(v)
        t = (ix * au + iy * av + it) * r
        u = au - ix * t
        v = av - iy * t
    return np.stack([u, v])


def median3(f):
    """3x3 median per component with replicated borders."""
    h, w = f.shape[1:]
    yi = np.arange(h)
    xi = np.arange(w)
    stack = []
    for dy in (-1, 0, 1):
        for dx in (-1, 0, 1):
            stack.append(f[:, clamp_index(yi + dy, h)][:, :, clamp_index(xi + dx, w)])
    return np.median(np.stack(stack), axis=0)


def run_job(prev0, cur0, levels, caps, stages=32, tri_prev2=None, cfg=None, post=True):
    """Output flow at level 1 in level-1 pixels, shape (2, H1, W1).

    caps are passes per level, level 1 first; a pass is `stages` iterations.
    """
    cfg = dict(DEFAULTS, **(cfg or {}))
    pyr_prev = pyramid(prev0, levels, cfg)
    pyr_cur = pyramid(cur0, levels, cfg)
    pyr_prev2 = pyramid(tri_prev2, levels, cfg) if tri_prev2 is not None else None
    flow = None
    for level in range(levels, 0, -1):
        h, w = pyr_prev[level].shape
        if flow is None:
            up = np.zeros((2, h, w))
        else:
            up = upsample(flow, w, h)
        passes = caps[level - 1]
        if passes == 0:
            flow = up
            continue
        if pyr_prev2 is None:
            ip = warp(pyr_cur[level], up, 1.0)
            ix, iy, it = gradients(pyr_prev[level], ip, None, cfg)
        else:
            ip = warp(pyr_cur[level], up, 1.0)
            im = warp(pyr_prev2[level], up, -1.0)
            ix, iy, it = gradients(pyr_prev[level], ip, im, cfg)
        du = jacobi(np.zeros((2, h, w)), ix, iy, it, cfg["alpha2"], passes * stages)
        flow = up + du
    if post:
        flow = median3(flow)
    return flow


def mean_angular_error(flow, truth, margin=0):
    """Mean angle in degrees between (u, v, 1) and (ue, ve, 1)."""
    if margin:
        flow = flow[:, margin:-margin, margin:-margin]
        truth = truth[:, margin:-margin, margin:-margin]
    u, v = flow
    ue, ve = truth
    num = u * ue + v * ve + 1.0
    den = np.sqrt((u * u + v * v + 1.0) * (ue * ue + ve * ve + 1.0))
    return float(np.degrees(np.arccos(np.clip(num / den, -1.0, 1.0))).mean())
