Datapath arithmetic
===================

This chapter fixes every word length and rounding rule of the pixel datapath.
The fixed-point model in ``dv/model`` implements exactly these rules, and the
RTL must match it bit for bit. Field positions and constants are also given as
localparams in ``rtl/rtm_defs.vh``.

Conventions
-----------

Qm.n is a fixed-point number with m integer bits and n fraction bits. A signed
format carries its sign in addition to m. All shifts of signed values are
arithmetic.

``rnd(x, s)`` is ``(x + 2^(s-1)) >> s`` for s > 0 and ``x`` for s = 0. It rounds
half up (towards positive infinity on a tie), for signed and unsigned values
alike.

``sat(x, n)`` clamps x to the n-bit two's-complement range
[-2^(n-1), 2^(n-1) - 1]. ``satu(x, n)`` clamps to [0, 2^n - 1].

``clamp(i, lo, hi)`` is ``min(max(i, lo), hi)``. Every border of the pyramid,
gradient, solver window, upsampler and median is handled by clamping the
sample index into the image, which replicates the border pixel.

Level sizes are ``W(l+1) = (W(l) + 1) >> 1`` and ``H(l+1) = (H(l) + 1) >> 1``.
Pixel (i, j) of level l+1 sits on pixel (2i, 2j) of level l.

Formats
-------

.. list-table::
   :header-rows: 1

   * - Variable
     - Format
     - Bits
     - Notes
   * - Level-0 luma
     - unsigned Q10.0
     - 16
     - bits 9:0 used, bits 15:10 ignored
   * - Pyramid luma, levels 1 to 4
     - unsigned Q10.6
     - 16
     -
   * - Flow F, propagated flow U
     - signed Q9.6
     - 16 per component
     - u in bits 15:0, v in bits 31:16 of a 32-bit word
   * - Residual du
     - signed Q4.11
     - 16 per component
     - same packing as flow
   * - Ix, Iy, It
     - signed Q10.5
     - 16
     -
   * - Reciprocal R
     - 11-bit mantissa, 5-bit exponent
     - 16
     - value ``(2048 + m) * 2^-(E + 11)``, m in bits 10:0, E in bits 15:11
   * - Gradient record G
     - Ix, Iy, It, R
     - 64
     - Ix in 15:0, Iy in 31:16, It in 47:32, R in 63:48
   * - Window sum ``sum8``
     - signed Q8.11
     - 20
     -
   * - Data term S
     - signed Q18.5
     - 24
     -
   * - Step t
     - signed Q3.20
     - 24
     - saturated
   * - Confidence
     - unsigned Q8.0
     - 8
     -
   * - Pyramid kernel k0, k1, k2
     - unsigned, sum 256
     - 9, 8, 8
     - default 102, 63, 14
   * - Prefilter p0, p1 and derivative d1
     - unsigned Q2.14
     - 16
     - default p0 = 9014, p1 = 3685, d1 = 7395
   * - alpha^2
     - unsigned Q16.0, 10-bit intensity units
     - 16
     - default 1600 (alpha = 10 at 8 bits, times 4)
   * - Confidence gain
     - unsigned Q8.8
     - 16
     - default 2048 (8.0)

Word lengths
------------

The formats above were fixed by the method of Minegishi et al., "VLSI
Architecture Study of a Real-Time Scalable Optical Flow Processor for Video
Segmentation" (IEICE Trans. Electron., 2006, section 2.2). The study starts
from the double-precision model and rounds one variable at a time to a
candidate width, keeping the narrowest 16-bit or 24-bit format whose mean
angular error and iteration count match the double model. ``make wordlength``
runs it on three 256 x 192 sequences (a 3.6-pixel and a 17-pixel translation
at level 1 and a 3 % zoom) with four levels and 512 iterations a level. The
iteration count is the number of level-1 iterations until the mean change per
pixel falls below 10^-4 pixel.

.. list-table::
   :header-rows: 1

   * - Variable
     - Candidate
     - Bits
     - Mean angular error (deg)
     - Iterations
   * - double model
     -
     -
     - 1.566
     - 247
   * - luma
     - Q10.2 / **Q10.6** / Q10.14
     - 12 / 16 / 24
     - 1.568 / 1.566 / 1.566
     - 247 / 247 / 247
   * - gradients
     - Q10.1 / **Q10.5** / Q10.13
     - 12 / 16 / 24
     - 1.572 / 1.566 / 1.566
     - 246 / 247 / 247
   * - reciprocal mantissa
     - 7 / **11** / 19 bits
     - 8 / 12 / 20
     - 1.566 / 1.566 / 1.566
     - 247 / 247 / 247
   * - du
     - Q4.7 / **Q4.11** / Q4.19
     - 12 / 16 / 24
     - 2.212 / 1.580 / 1.566
     - 134 / 230 / 247
   * - step t
     - Q3.12 / **Q3.20**
     - 16 / 24
     - 1.579 / 1.566
     - 399 / 247
   * - flow
     - Q9.2 / **Q9.6** / Q9.14
     - 12 / 16 / 24
     - 3.941 / 1.624 / 1.566
     - 272 / 247 / 247
   * - all chosen formats
     -
     -
     - 1.657
     - 230

A 16-bit step t costs 60 % more iterations, so t keeps 24 bits. A 12-bit du
or flow loses accuracy. The reciprocal needs few mantissa bits, and 11 are
kept because the 16-bit record field holds them with the exponent.

Pyramid
-------

Level 0 is converted with ``p = L0[9:0] << 6``. A level is filtered
horizontally at even columns and vertically at even rows with the symmetric
kernel (k2, k1, k0, k1, k2). The horizontal pass is computed on every row and
the vertical pass reads the horizontally filtered rows.

.. code-block:: text

   h(2i, y) = rnd(k0*p(2i) + k1*(p(2i-1) + p(2i+1)) + k2*(p(2i-2) + p(2i+2)), 8)
   q(2i, 2j) = rnd(k0*h(2j) + k1*(h(2j-1) + h(2j+1)) + k2*(h(2j-2) + h(2j+2)), 8)

Indices are clamped into [0, W-1] and [0, H-1] of the source level. Because the
kernel sums to 256 the result fits 16 bits without saturation. Level l+1 is
built from level l as written (16-bit values), in cascade.

Flow upsampler
--------------

U at level l is twice the bilinear interpolation of F(l+1) at (x/2, y/2), per
component, with ``xc = x >> 1``, ``yc = y >> 1``, and neighbour indices clamped
to the coarse level (``xn = min(xc + 1, Wc - 1)``, ``yn = min(yc + 1, Hc - 1)``).
With a = F(xc, yc), b = F(xn, yc), c = F(xc, yn), d = F(xn, yn):

.. code-block:: text

   x even, y even:  U = sat(2*a, 16)
   x odd,  y even:  U = sat(a + b, 16)
   x even, y odd:   U = sat(a + c, 16)
   x odd,  y odd:   U = sat(rnd(a + b + c + d, 1), 16)

At the coarsest level of the job U is zero and F(l+1) is not read.

Warp
----

The warped frame is sampled at (x + u, y + v), and in three-frame mode the
second one at (x - u, y - v), where (u, v) is U at the output pixel. Positions
are in Q6 pixels.

.. code-block:: text

   X = clamp(64*x + u, 0, 64*(W-1))
   Y0 = clamp(64*y + v, 0, 64*(H-1))
   top = max(0, y - 32),  bot = min(H - 1, y + 33)
   Y = clamp(Y0, 64*top, 64*bot)         counted when Y != Y0
   xi = X >> 6, fx = X & 63, x1 = min(xi + 1, W - 1)
   yi = Y >> 6, fy = Y & 63, y1 = min(yi + 1, bot)
   a = I(xi, yi), b = I(x1, yi), c = I(xi, y1), d = I(x1, y1)
   sample = rnd((64-fx)*(64-fy)*a + fx*(64-fy)*b + (64-fx)*fy*c + fx*fy*d, 12)

For the second frame u and v are negated before the same steps. The clamped
count of a pass is the number of samples, over both warped frames, whose Y was
changed by the clamp to the cached rows. A line cache holds 68 rows of the
level width, so two rows outside the window are free for loading.

Temporal filter
---------------

Two-frame mode, with I0 the previous frame and Ip the current frame warped:

.. code-block:: text

   A = (I0 + Ip + 1) >> 1                      unsigned 16 bits
   T = Ip - I0                                 signed 17 bits

Three-frame mode, with I0 the middle frame, Ip the next frame warped at x + U
and Im the previous frame warped at x - U:

.. code-block:: text

   A = satu(rnd(p1*(Im + Ip) + p0*I0, 14), 16)
   T = sat(rnd(d1*(Ip - Im), 14), 17)

Spatial filters
---------------

The vertical pass uses rows y-1, y, y+1 of A and T, clamped into the level.

.. code-block:: text

   PA = satu(rnd(p1*(A(y-1) + A(y+1)) + p0*A(y), 14), 16)
   DA = sat(rnd(d1*(A(y+1) - A(y-1)), 14), 17)
   PT = sat(rnd(p1*(T(y-1) + T(y+1)) + p0*T(y), 14), 17)

The horizontal pass uses columns x-1, x, x+1 of the vertical results, clamped.

.. code-block:: text

   Ix = sat(rnd(d1*(PA(x+1) - PA(x-1)), 15), 16)
   Iy = sat(rnd(p1*(DA(x-1) + DA(x+1)) + p0*DA(x), 15), 16)
   It = sat(rnd(p1*(PT(x-1) + PT(x+1)) + p0*PT(x), 15), 16)

Reciprocal
----------

.. code-block:: text

   D = (alpha2 << 10) + Ix*Ix + Iy*Iy          unsigned 32 bits, Q22.10
   k = index of the most significant one of D  (10 <= k <= 31)
   x = D >> (k - 15) if k >= 15, else D << (15 - k)      Q1.15 in [1, 2)
   y0 = SEED[x[14:8]]                          Q1.16
   e = rnd(2^32 - x*y0, 15)                    Q1.16
   y1 = rnd(y0*e, 16)                          Q1.16
   m0 = y1 >> 4                                Q1.12
   if x*(2*m0 + 1) < 2^28:       M12 = m0 + 1
   else if x*(2*m0 - 1) > 2^28:  M12 = m0 - 1
   else:                         M12 = m0
   if M12 == 4096:  R = {E = k - 10, m = 0}
   else:            R = {E = k - 9,  m = M12 - 2048}

``SEED[i] = round(2^16 / (1 + (i + 0.5) / 128))`` for i in 0 to 127, rounding
half up. M12 is the correctly rounded value of 2^27 / x for every x, which
``make model-test`` checks exhaustively over all 32,768 values of x. In a
zero-gradient region x is exact, so R is the correctly rounded reciprocal of
alpha^2.

Jacobi update
-------------

For each component, with the 3x3 window of du around (x, y) clamped into the
level, N, S, E, W the four neighbours and NE, NW, SE, SW the diagonals:

.. code-block:: text

   sum8 = 2*(N + S + E + W) + (NE + NW + SE + SW)
   avg  = sat(rnd(sum8 * 43691, 19), 16)                    Q4.11

   S  = rnd(Ix*avg_u + Iy*avg_v + (It << 11), 11)          Q18.5, 24 bits
   Pm = S * (2048 + m)
   t  = sat(Pm << (4 - E), 24)          if E <= 4
   t  = sat(rnd(Pm, E - 4), 24)         if E > 4           Q3.20

   du' = sat(avg_u - rnd(Ix*t, 14), 16)
   dv' = sat(avg_v - rnd(Iy*t, 14), 16)

S never overflows 24 bits for 16-bit inputs. A stage of the chain applies this
update once to every pixel of the level. Stage k of the chain therefore gives
exactly k iterations of its input.

Change accumulator
------------------

The last stage of the chain adds ``|du' - du_c| + |dv' - dv_c|`` for every
pixel it emits into a 48-bit sum, where du_c is the centre of its window (the
same pixel one iteration earlier). At a striped level only core columns are
added. The level stops early after a pass that iterated when
``sum * 32 < THRESH * W * H``. THRESH is in units of 2^-16 pixel per pixel, and
a THRESH of zero never stops.

Propagation
-----------

.. code-block:: text

   F = sat(U + rnd(du, 5), 16)       per component

In a ZERO pass du is zero, so F = U.

Median and confidence
---------------------

At level 1 the output flow is the 3x3 median of F, per component, with
clamped indices: the fifth smallest of the nine values. Without the post stage
F is written as it is.

The confidence uses the unfiltered du and the pixel's gradient record.

.. code-block:: text

   r    = rnd(Ix*du + Iy*dv + (It << 11), 11)          Q18.5
   conf = 255 - min(255, rnd(|r| * gain, 13))

A ZERO pass writes confidence 0.
