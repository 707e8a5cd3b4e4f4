Triangle setup and binning
~~~~~~~~~~~~~~~~~~~~~~~~~~

Setup turns each screen-path triangle from primitive assembly into integer edge equations, a
pixel bounding box and the 64-byte parameter record. The binner then tests every 32x32 bin
inside the box against the edges and hands the list writer the bins that may hold a covered
sample. Everything here is exact integer arithmetic except the depth plane and the barycentric
scales, which follow a fixed sequence of FP32 operations so that a model reproduces them bit for
bit.

A triangle arrives as three vertices in submission order (vertex 0, 1 and 2 are ``v[0]``,
``v[1]`` and ``v[2]`` of ``pa_tri_t``). On the screen path each vertex has integer coordinates
X and Y in 1/256 pixel relative to the render-area origin, inside the guard band, so both lie in
[-2^21, 2^21 - 1]. Setup reads the low 24 bits of the ``x`` and ``y`` triples as signed values.
Assembly has already computed the determinant

   det = (X1 - X0) * (Y2 - Y0) - (X2 - X0) * (Y1 - Y0)

exactly, dropped every triangle with det = 0, and set ``det_positive`` (det > 0) and
``front_facing``. Setup and the binner take up to one token per clock, which is more than the
one triangle every two clocks that the front end needs.

Edge equations
^^^^^^^^^^^^^^

Edge i lies opposite vertex i. With j = (i + 1) mod 3 and k = (i + 2) mod 3 its coefficients
are the exact integers

   a_i = Y_j - Y_k,  b_i = X_k - X_j,  c_i = X_j * Y_k - X_k * Y_j

and all three edges are negated (a, b and c together) when det < 0. After this normalization
the triangle's interior is where every edge is positive. A sample at (sx, sy), in 1/256 pixel,
is inside the triangle when, for each edge, E_i = a_i * sx + b_i * sy + c_i is greater than
zero, or equal to zero with the edge's tie bit set. The tie bit implements the top-left rule
(y grows downward):

   tie_i = (a_i > 0) or (a_i = 0 and b_i > 0)

An edge shared by two triangles of opposite orientation gets exactly negated coefficients, so
its tie bit is set in exactly one of them, and a sample on the edge belongs to one triangle.

Sample positions are given in 1/256 pixel. Pixel (px, py) has its centre at
(256 * px + 128, 256 * py + 128). A single-sample pass samples the centre only. A 4x pass
samples the centre plus these offsets:

====== ============= =============
Sample x offset      y offset
====== ============= =============
0      -32           -96
1      96            -32
2      -96           32
3      32            96
====== ============= =============

Bounding box
^^^^^^^^^^^^

The box holds every pixel that can contain a covered sample. With m = 0 in a single-sample pass
and m = 96 in a 4x pass, and minX, maxX, minY, maxY the extents of the three vertices:

   px_lo = ceil((minX - 128 - m) / 256),  px_hi = floor((maxX - 128 + m) / 256)

and likewise py_lo and py_hi from minY and maxY. The box is then clamped to the render area:
x0 = max(px_lo, 0), x1 = min(px_hi, width - 1), y0 = max(py_lo, 0),
y1 = min(py_hi, height - 1). The box is empty when x0 > x1 or y0 > y1. An empty box is sent as
x0 = y0 = 1 and x1 = y1 = 0, and a triangle with an empty box lists no bin.

Setup takes the render area (width, height and ``msaa4``) from the most recent
``FE_PASS_BEGIN`` token. Until the first one after reset the area is zero, so every box is
empty.

Depth plane and barycentric scales
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The plane gives depth z/w as an affine function of the sample position, anchored at vertex 0:

   z(sx, sy) = z_ref + dzdx * (sx - X0) + dzdy * (sy - Y0)

Anchoring at a vertex keeps the constant term at the vertex's own depth. A plane built from the
adjugate's constant terms cancels badly in FP32: a 10-pixel triangle on the far plane
(z = w = 1) of a 3840x2160 area would evaluate to 1.000019 and fail a less-equal test against a
cleared depth of 1.

Every step below is one FP32 operation as defined in the FP32 arithmetic section (round to
nearest even, subnormal inputs read as zero, subnormal results flushed to zero). recip(x) is the
correctly rounded 1/x and a - b is the sum of a and b with the sign of b inverted. The order is:

#. r_i = recip(w_i) for i = 0, 1, 2, where w_i is the vertex's clip w.
#. d_i = z_i * r_i for i = 0, 1, 2, where z_i is the vertex's clip z.
#. dd1 = d1 - d0 and dd2 = d2 - d0.
#. ex1 = X1 - X0, ey1 = Y1 - Y0, ex2 = X2 - X0, ey2 = Y2 - Y0, converted to FP32. They have at
   most 23 significant bits, so the conversion is exact (zero converts to +0).
#. detf = det converted to FP32 with round to nearest even, and rdet = recip(detf). Here det is
   the signed determinant, before any normalization.
#. p1 = dd1 * ey2, p2 = dd2 * ey1, p3 = dd2 * ex1, p4 = dd1 * ex2.
#. q1 = p1 - p2 and q2 = p3 - p4.
#. dzdx = q1 * rdet and dzdy = q2 * rdet.

z_ref is d0. The barycentric scale of vertex i is r_i. The clamp bit is set when every vertex
has 0 <= z_i <= w_i, compared as IEEE values without flushing (-0 equals +0).

Parameter record
^^^^^^^^^^^^^^^^

Setup fills ``screen_record_t`` as follows. The list writer fills ``state_line``.

================= ===============================================================
Field             Value
================= ===============================================================
vx[i], vy[i]      X_i and Y_i (24-bit signed)
clamp             Clamp bit above
z_ref             d0
dzdx, dzdy        Plane slopes above, per 1/256 pixel
bary_scale[i]     r_i
index[i]          Vertex index of vertex i
state_line        Zero (written by the list writer)
det_positive      From assembly
front_facing      From assembly
kind              REC_SCREEN
reserved          Zero
================= ===============================================================

The record occupies ``record[511:0]`` of ``setup_tri_t`` and of the binner's beats, and
``record[1023:512]`` is zero.

Setup output
^^^^^^^^^^^^

Setup keeps token order. A triangle leaves as an ``FE_TRI`` token with the fields below. Every
other token (``FE_STATE``, ``FE_PASS_BEGIN``, ``FE_PASS_END``) leaves with its kind and area
copied from the input, ``rec_kind`` = REC_SCREEN and every other field zero.

================= ===============================================================
Field             Value for a triangle
================= ===============================================================
kind              FE_TRI
area              The render area in use (last ``FE_PASS_BEGIN``)
rec_kind          REC_SCREEN
record            Parameter record
edges[i]          a_i, b_i (sign-extended to 32 bits), c_i (56 bits), tie_i, after
                  normalization
bbox              Clamped box, or the empty encoding
================= ===============================================================

The homogeneous path (triangles with a vertex outside the guard band or with w <= 0, the
42-bit triples with their scale exponent, and ``homog_record_t``) is reserved and not built.
Assembly rejects these triangles, so ``pa_tri_t.homogeneous`` is always zero at setup.

Bin test and walk order
^^^^^^^^^^^^^^^^^^^^^^^

Bins are 32x32 pixels, and bin (bx, by) covers pixels 32 * bx to 32 * bx + 31 in x and
likewise in y. The bins of a non-empty box run from (x0 / 32, y0 / 32) to (x1 / 32, y1 / 32),
rounded down. The binner walks them in 2x2 steps. The first step's top-left bin is the box's
top-left bin. Steps go left to right by two bins, then down by two bins, so step (u, v) has its
top-left bin at (bx_lo + 2u, by_lo + 2v). Within a step the four slots are:

==== ========================
Slot Bin
==== ========================
0    (bx, by), top left
1    (bx + 1, by), top right
2    (bx, by + 1), bottom left
3    (bx + 1, by + 1), bottom right
==== ========================

A slot whose bin lies outside the box's bin range is unused.

Each bin in range is tested against each normalized edge at the bin's most positive sample
corner. The corner's x is the largest sample x in the bin (256 * (32 * bx + 31) + 128 + m) when
a_i > 0 and the smallest (256 * 32 * bx + 128 - m) otherwise, and its y is chosen the same way
from b_i. Edge i excludes the bin when E_i at that corner is negative, or zero with tie_i clear.
A bin is listed when no edge excludes it. Because each E_i is largest at that corner over the
bin's samples, every bin that holds a covered sample is listed. The test uses the whole bin,
even where it reaches past the render area.

Binner output
^^^^^^^^^^^^^

A triangle produces one ``bin_beat_t`` per step that lists at least one bin, in walk order.
Slot k of the step goes to ``hit[k]``: a listed bin has ``valid`` = 1 and its ``bx``, ``by``,
and every other slot is all zero. Every beat of the triangle carries its kind, area,
``rec_kind`` and record. The first beat has ``first`` = 1 and the last has ``last`` = 1 (a
single beat has both). A triangle that lists no bin, including one with an empty box, sends
exactly one beat with ``first`` = ``last`` = 1 and no valid hit, so the list writer still sees
it, and writes no record for it.

Every other token becomes exactly one beat with its kind, area, ``rec_kind`` and record copied,
``first`` = ``last`` = 1 and no valid hit.

================ =============================================================================
Counter output   Value
================ =============================================================================
bin_hits_o       Number of valid hits in the beat taken by the list writer in this cycle, 0 to 4
tri_binned_o     One in the cycle that the first beat of a triangle with at least one listed bin
                 is taken
================ =============================================================================

Rates
^^^^^

Setup takes one triangle per clock without back-pressure, and its rate target is one triangle
every two clocks. The binner spends one clock per 2x2 step, and one clock on a triangle with an
empty box, so a triangle whose box covers up to four bins takes at most two clocks and a large
triangle lists up to four bins per clock.
