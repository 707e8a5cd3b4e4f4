Primitive assembly
~~~~~~~~~~~~~~~~~~

Primitive assembly takes the vertices of each ``DRAW`` from the vertex port, builds triangles
from them, and decides for each triangle whether it is rejected or goes on to setup. Vertices
are transformed to screen space one by one, so a strip or fan transforms every vertex once. A
draw takes exactly ``vertex_count`` vertices from the port, restart vertices included, and a
draw of a dropped pass takes its vertices and does nothing else.

Assembly
^^^^^^^^

Vertices are numbered v0, v1, ... in the order they arrive, counting only the vertices of the
current primitive (see restart below). Triangle i is built as follows.

============== =========================================== ===================================
Topology       Triangle i                                  Triangles from n vertices
============== =========================================== ===================================
TOPO_TRI_LIST  (v3i, v3i+1, v3i+2)                         floor(n / 3)
TOPO_TRI_STRIP (vi, vi+1, vi+2) for even i,                n - 2 for n >= 3
               (vi+1, vi, vi+2) for odd i
TOPO_TRI_FAN   (v0, vi+1, vi+2)                            n - 2 for n >= 3
============== =========================================== ===================================

Topology value 3 builds no triangle. When ``restart_enable`` is set, a vertex whose index equals
``restart_index`` is not a vertex of any triangle. It ends the current primitive, so one or two
vertices of an unfinished list triangle are discarded, and the next vertex is v0 of a new list,
strip or fan (the strip parity starts again at even). Every triangle that is built counts as
one ``CNT_TRI_IN``.

Vertex transform
^^^^^^^^^^^^^^^^

Each vertex (x, y, z, w) is mapped to the render area with the draw's viewport. Every step
below is one FP32 operation as defined in the FP32 arithmetic section (round to nearest even,
subnormal inputs and results replaced by zero of the same sign), done in this order::

   rw = recip(w)
   xs = (x * rw) * vp_x_scale + vp_x_offset
   ys = (y * rw) * vp_y_scale + vp_y_offset

xs and ys are then converted to integers in units of 1/256 pixel, X = RNE(xs x 256) and
Y = RNE(ys x 256), rounding a value halfway between two integers to the even one. The
multiplication by 256 is exact, so X is xs rounded to 8 fraction bits. A vertex is snapped when
all of the following hold:

* x, y, z and w are all finite,
* w > 0, compared in FP32 with denormals read as zero, so a denormal w is not above zero,
* xs and ys are finite, and
* GUARD_BAND_MIN <= X <= GUARD_BAND_MAX and GUARD_BAND_MIN <= Y <= GUARD_BAND_MAX, that is
  -2097152 to 2097151 (-8192 to just under 8192 pixels).

Every vertex also gets its homogeneous screen coordinates, again one FP32 operation per step in
this order::

   xh = (x * vp_x_scale) + (w * vp_x_offset)
   yh = (y * vp_y_scale) + (w * vp_y_offset)

For w > 0 these are xs and ys multiplied by w, without the division.

Vertex triples
^^^^^^^^^^^^^^

Every vertex of a triangle is an integer triple (X, Y, W) of ``HCOORD_W`` = 42-bit signed
values in ``pa_vertex_t`` (``x``, ``y``, ``w``), with an 8-bit ``scale_exp``. A sample position
(sx, sy) in 1/256 pixel is the homogeneous point (sx, sy, 1), so up to rounding a vertex triple
is a positive multiple of (256 xh, 256 yh, w), the vertex's clip position in these units.

A snapped vertex has the triple (X, Y, 1) from above, ``snapped`` = 1 and ``scale_exp`` = 0.
This holds on both paths.

Any other vertex keeps its homogeneous coordinates. Let w' be w with a denormal read as zero of
the same sign, and let M be the largest of the exact magnitudes of 256 xh, 256 yh and w'. When
M = 0 the triple is (0, 0, 0) and k = 0. Otherwise

   k = min(39 - floor(log2(M)), 159)

and the triple is

   X = RNE(256 xh 2^k),  Y = RNE(256 yh 2^k),  W = RNE(w' 2^k)

where RNE rounds the exact value to the nearest integer and a value halfway between two integers
to the even one. The scaled values are exact binary fractions, so the rounding is the only
approximation. The largest component then lies in [2^39, 2^40) and is exact, except for a vertex
with M < 2^-120, whose k is held at 159. ``scale_exp`` is k + 96 (k is never below -96, because
M < 2^136), and ``snapped`` = 0. Because the triple keeps at least 40 bits, the edge through a
vertex far outside the screen stays within a small fraction of a pixel of its FP32 position. A
triple rounded to 24 bits would not: a vertex at x = 10000 pixels with w = 1.1 would move to
x = 11000.

Examples, with the identity viewport offset 0 and scale 1 (so xh = x, yh = y):

=================================== ============================== =====
Clip (x, y, w)                      Triple (X, Y, W)               k
=================================== ============================== =====
(1, 0, 0)                           (2^39, 0, 0)                   31
(-3, 1, -0.5)                       (-3 x 2^38, 2^38, -2^29)       30
(1.5, 2, 2^-31)                     (3 x 2^37, 2^39, 0)            30
=================================== ============================== =====

In the last example W = 2^-1 rounds to the even integer 0, so the vertex is a point at infinity.

Triangle rules
^^^^^^^^^^^^^^

A triangle takes the screen path when all three vertices are snapped, and the homogeneous path
otherwise. The rules below are applied in this order, and the first that applies decides the
triangle's fate and the one counter that counts it.

===== ===================================================================== =====================
Order Case                                                                  Outcome and counter
===== ===================================================================== =====================
1     Any of the twelve values x, y, z, w of the three vertices is NaN or    Rejected,
      infinite                                                               ``CNT_TRI_NAN``
2     All three vertices are beyond one clip plane                          Rejected,
                                                                             ``CNT_TRI_FRUSTUM``
3     Homogeneous path, and xh or yh of a vertex that is not snapped is     Rejected,
      NaN or infinite                                                        ``CNT_TRI_NAN``
4     Homogeneous path, and no vertex has w > 0 (FP32 compare, denormals    Rejected,
      read as zero): the triangle lies behind the eye                       ``CNT_TRI_FRUSTUM``
5     det = 0                                                               Rejected,
                                                                             ``CNT_TRI_ZERO_AREA``
6     The cull mode rejects the facing                                      Rejected,
                                                                             ``CNT_TRI_CULLED``
7     Homogeneous path otherwise                                            Goes to setup,
                                                                             ``CNT_TRI_HOMOG``
8     Otherwise (screen path)                                               Goes to setup
===== ===================================================================== =====================

A vertex is beyond a plane when one of these FP32 compares on its clip-space values holds:
x > w, x < -w, y > w, y < -w, z < 0 or z > w. Denormals read as zero and +0 equals -0 in the
compares.

The determinant det is the exact determinant of the 3x3 integer matrix whose columns are the
three vertex triples (rows X, Y and W)::

   det = X0 (Y1 W2 - Y2 W1) + X1 (Y2 W0 - Y0 W2) + X2 (Y0 W1 - Y1 W0)

Its magnitude is below 2^123. On the screen path, where every W is one, it is

   det = (X1 - X0)(Y2 - Y0) - (X2 - X0)(Y1 - Y0)

and it is positive for a triangle that runs clockwise on screen (x to the right, y down). On
the homogeneous path the sign has the same meaning for the part of the triangle in front of the
eye, since every triple is a positive multiple of the vertex's clip position. A triple of all
zeros makes det zero, so such a triangle is rejected as zero area. A triangle is front facing
when (det > 0) equals (front_face = ``FRONT_CW``). ``CULL_BACK`` rejects triangles that are not
front facing, ``CULL_FRONT`` rejects front-facing ones, and ``CULL_NONE`` and the value 3 reject
none.

A triangle that goes on to setup carries its three vertices in assembly order, each as its
triple with ``scale_exp``, ``snapped``, its clip-space z, its clip-space w and its index,
together with ``homogeneous`` (1 on the homogeneous path), ``det > 0`` and the facing. A
triangle is never split. The part of a homogeneous-path triangle behind the eye or beyond the
near and far planes is removed later, by the inside test and the per-sample depth range.

Dropped draws
^^^^^^^^^^^^^

A draw of an invalid pass takes exactly ``vertex_count`` vertices from the vertex port, builds
no triangle and counts nothing.
