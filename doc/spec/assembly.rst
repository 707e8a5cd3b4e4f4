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

Triangle rules
^^^^^^^^^^^^^^

The rules are applied in this order, and the first that applies decides the triangle's fate and
the one counter that counts it.

===== ===================================================================== =====================
Order Case                                                                  Outcome and counter
===== ===================================================================== =====================
1     Any of the nine values x, y, z, w of the three vertices is NaN or      Rejected,
      infinite                                                               ``CNT_TRI_NAN``
2     All three vertices are beyond one clip plane                          Rejected,
                                                                             ``CNT_TRI_FRUSTUM``
3     Any vertex is not snapped                                             Rejected,
                                                                             ``CNT_TRI_HOMOG``
4     det = 0                                                               Rejected,
                                                                             ``CNT_TRI_ZERO_AREA``
5     The cull mode rejects the facing                                      Rejected,
                                                                             ``CNT_TRI_CULLED``
6     Otherwise                                                             Goes to setup
===== ===================================================================== =====================

A vertex is beyond a plane when one of these FP32 compares on its clip-space values holds:
x > w, x < -w, y > w, y < -w, z < 0 or z > w. Denormals read as zero and +0 equals -0 in the
compares.

The determinant is exact on the snapped integers,
det = (X1 - X0)(Y2 - Y0) - (X2 - X0)(Y1 - Y0), and is positive for a triangle that runs clockwise
on screen (x to the right, y down). A triangle is front facing when (det > 0) equals
(front_face = ``FRONT_CW``). ``CULL_BACK`` rejects triangles that are not front facing,
``CULL_FRONT`` rejects front-facing ones, and ``CULL_NONE`` and the value 3 reject none.

A triangle that goes on to setup carries its three vertices in assembly order, each as the
integer triple (X, Y, 1) with its clip-space z, its clip-space w and its index, together with
``det > 0`` and the facing.

Homogeneous path
^^^^^^^^^^^^^^^^

A triangle with a vertex that is not snapped belongs to the homogeneous path, which is not built
yet. Such a triangle is counted in ``CNT_TRI_HOMOG`` and rejected, so triangles that cross the
guard band or reach behind the eye are currently not drawn. This is the current limit of the
block.

The path is intended to work as follows. Every vertex of such a triangle becomes a 42-bit integer
triple (X, Y, W) from its FP32 homogeneous screen coordinates, scaled by one power of two per
vertex so that the largest of its three components has 24 significant bits, and rounded to
integers. The triples keep at least 16 more bits than the largest component, so W stays precise
when it is small against X and Y. Edge coefficients are the exact cross products of the triples,
and they are reduced to the rasterizer's width only after the cross products, with all three
coefficients of an edge shifted by one amount and truncated toward zero.

Dropped draws
^^^^^^^^^^^^^

A draw of an invalid pass takes exactly ``vertex_count`` vertices from the vertex port, builds
no triangle and counts nothing.
