Arithmetic
==========

Every value that reaches memory or decides coverage, depth or color is defined
here as integer arithmetic, so the reference model and the RTL agree bit for
bit. ``floor`` is the mathematical floor (toward minus infinity), ``>>`` on a
signed value is an arithmetic shift (the same as ``floor`` of a division by a
power of two). All products and sums are exact unless a step says otherwise.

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

A sample at ``(X, Y)`` of a pixel inside the target is covered exactly when
``E_k(X, Y) >= 0`` for all three edges. Two triangles that share an edge see
it with opposite orientation, so exactly one of them treats it as top-left,
and a sample on the shared edge is covered once.

A sample of a pixel outside the target is never covered. Its bit in
``sh_req_mask`` stays clear, and its words in the save area keep the clear
values.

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

The plane is kept as a depth at the anchor and two gradients, all signed
fixed point with 18 fraction bits, and every sample's depth follows from them
by addition. We take the gradients as exact quotients, correctly rounded, and
we keep only their low bits. The high bits of the two gradient terms cancel at
every sample inside the triangle, so dropping them never changes a covered
sample.

Gradients
^^^^^^^^^

In units of one depth LSB per 1/8 pixel, the exact gradients are::

  Nx = (Z1 - Z0)*dy2 - (Z2 - Z0)*dy1
  Ny = dx1*(Z2 - Z0) - dx2*(Z1 - Z0)
  gx = 32 * Nx / D
  gy = 32 * Ny / D

Each is rounded to 18 fraction bits, to nearest, ties away from zero. With
``n = |N|`` and ``a = |D|`` (``N`` is ``Nx`` or ``Ny``)::

  Q = floor((n * 2**24 + a) / (2 * a))
  G = Q    when N and D have the same sign
  G = -Q   otherwise

so ``G = 0`` when ``N = 0``, and ``|G - gx * 2**18| <= 1/2``. ``G`` itself is
not bounded. Because ``|Nx| < 2**46`` and ``a >= 1``, a sliver can need 70
bits.

Depth at the anchor
^^^^^^^^^^^^^^^^^^^

With the exact ``Gx`` and ``Gy``::

  ZA = wrap(Z0 * 2**18 + floor((Gx*(AX - X0) + Gy*(AY - Y0)) / 32))

where ``wrap(v)`` keeps the low 43 bits of ``v`` as a two's complement value,
``wrap(v) = ((v + 2**42) mod 2**43) - 2**42``. Because the floor divides by
32, ``ZA`` depends on the low 48 bits of ``Gx`` and ``Gy`` only. The record
carries ``ZA``, ``wrap(Gx)`` and ``wrap(Gy)``, each 43 bits.

Sample depth
^^^^^^^^^^^^

A sample at ``(X, Y)`` has the plane value::

  P = wrap(ZA + Gx*(X - AX)/32 + Gy*(Y - AY)/32)

Both divisions are exact because sample positions and the anchor are whole
multiples of 1/8 pixel. ``wrap`` of a sum is the sum of the wrapped terms,
wrapped again, so ``P`` can be formed from the record's 43-bit fields with
43-bit adders in any order and any grouping, and every partial sum (a tile
origin, a block, a quad) can be held in 43 bits. The sample depth is::

  z = clamp(floor((P + 2**17) / 2**18), 0, 2**24 - 1)

In D16 mode the stored and compared depth is ``z >> 8``.

``P`` of a sample outside the triangle can be any value, because its true
plane value may not fit 43 bits. Nothing may depend on the depth of a sample
that is not covered.

For example, take vertex 0 at (0.5, 0.5) and vertex 1 at (96.5, 32.5), both
at depth 0, and vertex 2 at (48.5 + 3/256, 16.5) at depth ``2**24 - 2``. Here
``D = -24576``, ``Nx = -(2**24 - 2) * 8192`` and
``Gx = 46912490526037`` (178956949.33 LSB per 1/8 pixel, about 2**45.4 in
the 2**-18 units), which the record keeps as ``wrap(Gx) = 2932025414997``.
The sample at (93.5, 31.5) lies on the left edge from vertex 0 to vertex 1,
is covered, and gets ``z = 0``, its exact depth.

Accuracy
^^^^^^^^

At a covered sample the exact plane value lies between the smallest and the
largest vertex depth, because it is a weighted mean of them with the
sample's edge functions ``F_k`` as weights. The rounding of ``G`` adds at most
``(|X - X0| + |Y - Y0|) / 2**24`` LSB, which is below 1/4 LSB for any
position below the coordinate limit, and the floor in ``ZA`` adds less than
2**-18 LSB. So for every covered sample of every triangle the interface
admits:

- ``P / 2**18`` is within 1/4 + 2**-18 LSB of the exact plane value, and it
  lies in ``[-2**16, 2**42)``, so ``wrap`` never changes a covered sample's
  ``P``.
- ``z`` is within 3/4 + 2**-18 LSB of the exact plane value.

The requirement compares ``z`` with a float64 evaluation of the plane,
``Z0 + gx*(X - X0)/32 + gy*(Y - Y0)/32`` rounded to nearest. That
evaluation has its own rounding error of a few parts in 2**53 of its largest
term. While both terms stay below 2**48 LSB its error is below 1/4 LSB, and
``z`` differs from it by at most one. Larger terms occur only on slivers with
gradients above 2**35 LSB per pixel, where the float64 value itself can be
many LSBs from the exact plane. There the exact plane value, computed with
integers and rounded to nearest, is the reference, and ``z`` differs from it
by at most one.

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
