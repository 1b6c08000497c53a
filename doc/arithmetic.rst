Arithmetic
==========

Every value that reaches memory or decides coverage, depth or color is defined
here as integer arithmetic, so the reference model and the RTL agree bit for
bit. ``floor`` is the mathematical floor (toward minus infinity), ``>>`` on a
signed value is an arithmetic shift (the same as ``floor`` of a division by a
power of two), and ``bitlen(n)`` is the number of bits of a positive integer
(``bitlen(1) = 1``). All products and sums are exact unless a step says
otherwise.

Coordinates
-----------

A vertex carries ``x`` and ``y`` as unsigned 16.8 fixed point. We work with the
raw integers ``X`` and ``Y`` in units of 1/256 pixel. A triangle is only set up
when every coordinate is below 8192.0, that is ``X < 2**21`` and
``Y < 2**21``. Depth ``Z`` is an unsigned 24-bit integer.

Screen coordinates grow to the right (x) and down (y). Pixel ``(px, py)``
covers ``[256*px, 256*px + 256)`` in both axes.

Sample positions
----------------

Sample offsets inside a pixel, in 1/256 pixel:

========  ============  ============
mode      sample        offset (x, y)
========  ============  ============
1x        0             (128, 128)
4x        0             (96, 32)
4x        1             (224, 96)
4x        2             (32, 160)
4x        3             (160, 224)
========  ============  ============

Every offset is a multiple of 32, so a sample position is a whole number of
1/8 pixels. In the depth equations we use ``u = X / 32`` and ``v = Y / 32``
for a sample at ``(X, Y)``.

Triangle setup
--------------

With vertices 0, 1 and 2::

  dx1 = X1 - X0    dy1 = Y1 - Y0
  dx2 = X2 - X0    dy2 = Y2 - Y0
  D   = dx1*dy2 - dx2*dy1

``D`` is the doubled signed area in units of 2**-16 square pixels, and
``|D| < 2**43``. A triangle with ``D = 0`` is culled. The sign of ``D`` only
orients the edges. Front and back facing come from the packet's facing bit,
never from ``D``.

Edge ``k`` is the edge opposite vertex ``k``, from vertex ``a`` to vertex
``b``:

====  ===  ===
k     a    b
====  ===  ===
0     1    2
1     2    0
2     0    1
====  ===  ===

With ``s = +1`` when ``D > 0`` and ``s = -1`` when ``D < 0``::

  A_k = -s * (Yb - Ya)          coefficient of X
  B_k =  s * (Xb - Xa)          coefficient of Y
  F_k(X, Y) = A_k*(X - Xa) + B_k*(Y - Ya)

so ``F_k`` is positive inside the triangle and ``F_0 + F_1 + F_2 = |D|``
everywhere. ``A_k`` and ``B_k`` fit 22-bit signed fields.

Top-left rule
^^^^^^^^^^^^^

Edge ``k`` is a top-left edge when ``A_k > 0``, or when ``A_k = 0`` and
``B_k > 0``. The first case is a left edge (the interior lies to its right),
the second a horizontal top edge (the interior lies below). Every other edge
gets a bias of one::

  bias_k = 0 for a top-left edge, else 1
  E_k(X, Y) = F_k(X, Y) - bias_k

A sample at ``(X, Y)`` is covered exactly when ``E_k(X, Y) >= 0`` for all three
edges. Two triangles that share an edge see it with opposite orientation, so
exactly one of them treats it as top-left, and a sample on the shared edge is
covered once.

Bounding box and anchor
^^^^^^^^^^^^^^^^^^^^^^^

The pixel bounding box is::

  xmin = floor(min(X0, X1, X2) / 256)    xmax = floor(max(X0, X1, X2) / 256)
  ymin = floor(min(Y0, Y1, Y2) / 256)    ymax = floor(max(Y0, Y1, Y2) / 256)

clamped to ``[0, width-1]`` and ``[0, height-1]``. If ``xmin > width-1`` or
``ymin > height-1`` before clamping, the triangle lies off the target and is
culled. The tile size ``T`` is 32 pixels at 1x and 16 at 4x. The anchor is the
top-left corner of the tile that holds ``(xmin, ymin)`` after clamping::

  AX = 256 * T * floor(xmin / T)
  AY = 256 * T * floor(ymin / T)

The record carries ``E_k(AX, AY)`` for the three edges (45-bit signed) and the
coefficients ``A_k`` and ``B_k``. Any other edge value follows by addition::

  E_k(X, Y) = E_k(AX, AY) + A_k*(X - AX) + B_k*(Y - AY)

Tile overlap test
^^^^^^^^^^^^^^^^^

Tile ``(tx, ty)`` spans pixels ``[T*tx, T*tx + T)`` by ``[T*ty, T*ty + T)``.
The binner visits every tile with ``floor(xmin/T) <= tx <= floor(xmax/T)`` and
``floor(ymin/T) <= ty <= floor(ymax/T)`` and adds the triangle to its list
exactly when, for each edge, the largest biased edge value over the tile's
four corners is not negative::

  cx = 256*T*tx + (A_k > 0 ? 256*T : 0)
  cy = 256*T*ty + (B_k > 0 ? 256*T : 0)
  overlap = E_k(cx, cy) >= 0 for k = 0, 1, 2

The corners are the closed square's corners, so the test is conservative by
at most the tile's right and bottom boundary lines. Together with the bounding
box this is the separating-axis test, so no tile that holds a covered sample
is missed.

Depth plane
-----------

The depth gradients in units of one depth LSB per 1/8 pixel, before rounding,
are::

  Nx = (Z1 - Z0)*dy2 - (Z2 - Z0)*dy1
  Ny = dx1*(Z2 - Z0) - dx2*(Z1 - Z0)
  gx = 32 * Nx / D
  gy = 32 * Ny / D

The hardware keeps each gradient as a signed fixed-point integer ``G`` with 18
fraction bits (``G ~ gx * 2**18``), computed from a reciprocal of ``|D|`` as
follows. The same steps give ``Gx`` from ``Nx`` and ``Gy`` from ``Ny``.

Reciprocal
^^^^^^^^^^

With ``a = |D|`` and ``La = bitlen(a)``::

  M  = floor(a * 2**17 / 2**La)            normalized, 2**16 <= M < 2**17
  i  = floor(M / 2**9) - 128               seed index, 0..127
  R0 = SEED[i]
  e  = 2**33 - M*R0
  R1 = R0 + floor(R0 * floor(e / 2**8) / 2**25)
  R1 = min(R1, 2**17 - 1)

The seed table is::

  SEED[i] = floor(2**33 / (2**16 + 512*i + 256) + 1/2)

``R1`` approximates ``2**33 / M``, so ``1/a ~ R1 * 2**(-16-La)``. The table has
128 entries of 17 bits and is generated (rtl/tn_setup_seed.v, by
scripts/gen_seed.py).

Gradient
^^^^^^^^

With ``n = |N|`` (``N`` is ``Nx`` or ``Ny``); when ``n = 0`` the gradient is 0.
``top17`` normalizes a positive integer to exactly 17 bits, shifting left when
it is shorter, and ``shl(x, k)`` is ``floor(x * 2**k)`` for either sign of
``k`` (an arithmetic right shift when ``k < 0``)::

  top17(t) = (shl(t, 17 - bitlen(t)), bitlen(t) - 17)

  (nh, sn) = top17(n)
  q1 = shl(floor(nh * R1 / 2**17), sn + 24 - La)    first estimate of n * 2**23 / a
  r  = n * 2**23 - q1 * a                           exact residual, signed
  (th, st) = top17(|r|)                             corr = 0 when r = 0
  corr = shl(th * R1, st - 16 - La)
  q2 = q1 + corr   when r >= 0
  q2 = q1 - corr   when r < 0
  G  = q2 with the sign of N times the sign of D

``G`` is then saturated to the 39-bit signed field, ``|G| <= 2**38 - 1``,
which bounds the gradient to about 2**20 depth LSBs per 1/8 pixel. The estimate
``q1`` keeps only 17 significant bits, so ``q1 * a`` needs one 17-bit limb of
``q1``. The residual correction brings the relative error of ``q2`` to about
2**-29.

Depth at the anchor
^^^^^^^^^^^^^^^^^^^

::

  ZA = Z0 * 2**18 + floor((Gx*(AX - X0) + Gy*(AY - Y0)) / 32)

``ZA`` is a 58-bit signed value with 18 fraction bits.

Sample depth
^^^^^^^^^^^^

A sample at ``(X, Y)`` has the plane value::

  P = ZA + Gx*(X - AX)/32 + Gy*(Y - AY)/32

Both divisions are exact because sample positions and the anchor are
multiples of 1/8 pixel. Because the sum is exact, the order of evaluation
never changes ``P``. The sample depth is::

  z = clamp(floor((P + 2**17) / 2**18), 0, 2**24 - 1)

In D16 mode the stored and compared depth is ``z >> 8``.

Accuracy
^^^^^^^^

``z`` is within one LSB of the float64 evaluation of the exact plane through
the three vertices (``Z0 + gx*(X-X0)/32 + gy*(Y-Y0)/32``, rounded to nearest)
for every covered sample, provided each plane term ``|gx*(X - X0)/32|`` and
``|gy*(Y - Y0)/32|`` stays below 2**29 and no gradient saturates. The bound
covers the gradient rounding (2**-18 per 1/8 pixel over at most 2**15 eighths
of the target), the floor in ``ZA`` and the reciprocal's relative error.
Slivers and planes outside these limits are drawn with the hardware's value
above, which the reference model reproduces exactly.

Color
-----

Shader colors are 10-bit unorm per channel. A channel of ``n`` bits in the
target format takes ``c >> (10 - n)``:

=========  ======================  ==============================
format     bits R, G, B, A         layout in the 32-bit slot
=========  ======================  ==============================
RGBA8      8, 8, 8, 8              R 7:0, G 15:8, B 23:16, A 31:24
RGB10A2    10, 10, 10, 2           R 9:0, G 19:10, B 29:20, A 31:30
RGB565     5, 6, 5, none           R 15:11, G 10:5, B 4:0
=========  ======================  ==============================

RGB565 has no alpha; a destination alpha reads as one (all ones).

Blend
^^^^^

The blend works per channel at the channel's own width ``n``, with ``one =
2**n - 1``. A factor is an ``n``-bit unorm value and a product is rounded to
nearest::

  mul(x, f) = (t + (t >> n)) >> n     with t = x*f + 2**(n-1)

Alpha values used as factors for a channel of another width are taken at that
channel's width: a source or constant alpha as ``c >> (10 - n)`` from its
10-bit value, a destination alpha by repeating its bits (RGB10A2's two-bit
alpha ``a`` gives ``a * one / 3``), and RGB565's missing alpha as ``one``.

======================  ================================  ==============
factor                  RGB                               alpha
======================  ================================  ==============
ZERO                    0                                 0
ONE                     one                               one
SRC_COLOR               s                                 sa
INV_SRC_COLOR           one - s                           one - sa
DST_COLOR               d                                 da
INV_DST_COLOR           one - d                           one - da
SRC_ALPHA               sa                                sa
INV_SRC_ALPHA           one - sa                          one - sa
DST_ALPHA               da                                da
INV_DST_ALPHA           one - da                          one - da
CONST_COLOR             c                                 ca
INV_CONST_COLOR         one - c                           one - ca
CONST_ALPHA             ca                                ca
INV_CONST_ALPHA         one - ca                          one - ca
SRC_ALPHA_SAT           min(sa, one - da)                 one
======================  ================================  ==============

With ``S = mul(s, fs)`` and ``Dd = mul(d, fd)``:

==========  ============================
operation   result
==========  ============================
ADD         min(S + Dd, one)
SUB         max(S - Dd, 0)
REV_SUB     max(Dd - S, 0)
MIN         min(s, d)
MAX         max(s, d)
==========  ============================

With blending off the result is ``s``. The color write mask then keeps the
destination value of every channel whose mask bit is clear.

4x resolve
^^^^^^^^^^

At 4x the writeback averages the four samples of a pixel per channel as
``(c0 + c1 + c2 + c3 + 2) >> 2``.
