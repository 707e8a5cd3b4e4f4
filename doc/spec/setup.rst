Triangle setup and binning
~~~~~~~~~~~~~~~~~~~~~~~~~~

Setup turns each triangle from primitive assembly into integer edge equations, a pixel bounding
box and a parameter record (64 bytes on the screen path, 128 bytes on the homogeneous path). The binner then tests every 32x32 bin
inside the box against the edges and hands the list writer the bins that may hold a covered
sample. Everything here is exact integer arithmetic except the depth plane and the barycentric
scales, which follow a fixed sequence of FP32 operations so that a model reproduces them bit for
bit.

A triangle arrives as three vertices in submission order (vertex 0, 1 and 2 are ``v[0]``,
``v[1]`` and ``v[2]`` of ``pa_tri_t``). The sections below up to the homogeneous path describe
the screen path (``homogeneous`` = 0). On the screen path each vertex has integer coordinates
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

================= ================= ===================================================
Field             Bits              Value
================= ================= ===================================================
vx[i]             23+24i:24i        X_i (24-bit signed)
vy[i]             95+24i:72+24i     Y_i (24-bit signed)
clamp             144               Clamp bit above
z_ref             176:145           d0
dzdx              208:177           Plane slope above, per 1/256 pixel
dzdy              240:209           Plane slope above, per 1/256 pixel
bary_scale[i]     272+32i:241+32i   r_i
index[i]          368+32i:337+32i   Vertex index of vertex i
state_line        458:433           Zero (written by the list writer)
det_positive      459               From assembly
front_facing      460               From assembly
kind              461               ``REC_SCREEN`` (0)
reserved          511:462           Zero
================= ================= ===================================================

The record occupies ``record[511:0]`` of ``setup_tri_t`` and of the binner's beats, and
``record[1023:512]`` is zero.

Homogeneous path
^^^^^^^^^^^^^^^^

A homogeneous-path triangle (``homogeneous`` = 1) has the 42-bit vertex triples
V_i = (X_i, Y_i, W_i) and ``scale_exp`` of the primitive assembly section. A snapped vertex has
W_i = 1, and any other vertex has k_i = ``scale_exp`` - 96. Assembly has dropped the triangles
with det = 0, where det is the exact determinant of the three triples, and set
``det_positive`` and ``front_facing`` from it. Setup takes at most one homogeneous triangle every
8 clocks and keeps token order across both paths.

Edge i lies opposite vertex i, with j = (i + 1) mod 3 and k = (i + 2) mod 3 as on the screen
path. Its exact coefficients are the cross product V_j x V_k:

   a_i = Y_j W_k - Y_k W_j,  b_i = X_k W_j - X_j W_k,  c_i = X_j Y_k - X_k Y_j

each below 2^81 in magnitude. The edge value at a sample, E_i(sx, sy) = a_i sx + b_i sy + c_i,
is the determinant of the matrix with columns (sx, sy, 1), V_j and V_k, and
det = X_i a_i + Y_i b_i + W_i c_i for any i. For two snapped vertices these are exactly the
screen-path coefficients.

All three edges are negated (a, b and c together) when det < 0. Each edge is then reduced on
its own: with s_i the smallest integer s >= 0 such that abs(a_i) < 2^(31 + s), abs(b_i) < 2^(31 + s)
and abs(c_i) < 2^(55 + s), the reduced coefficients are a_i, b_i and c_i divided by 2^s_i and
truncated toward zero (so -5 reduced by one bit is -2). The reduced a_i and b_i fit 32 bits and
c_i fits 56 bits. An edge between two snapped vertices has s_i = 0. An edge shared by two
triangles has exactly negated coefficients in the two, and keeps them after the reduction, so
its tie bit is set in exactly one triangle on either path. The tie bit is computed from the
reduced a_i and b_i with the screen-path rule, and the inside test is the screen path's, on the
reduced coefficients. That test selects exactly the part of the triangle in front of the eye.

The box of a homogeneous triangle is the whole render area, x0 = y0 = 0, x1 = width - 1 and
y1 = height - 1, or the empty encoding when the area is zero.

Perspective weights
^^^^^^^^^^^^^^^^^^^

The perspective-correct weight of vertex i at a sample is proportional to c_i E_i, where c_i is
the factor that turned the vertex's clip position into its triple: c_i = 2^k_i for a vertex that
is not snapped and 1/w_i for a snapped one. With the reduced edge value E'_i, which is about
E_i / 2^s_i, the weight is E'_i times 2^(k_i + s_i), or r_i 2^s_i for a snapped vertex, where
r_i = recip(w_i) as on the screen path. These are brought into FP32 range by one common power
of two per triangle:

#. t_i = k_i + s_i for a vertex that is not snapped, and t_i = e_i - 127 + s_i for a snapped
   vertex, where e_i is the 8-bit exponent field of r_i.
#. g = max(t_0, t_1, t_2).
#. For a vertex that is not snapped, ``bary_scale[i]`` = 2^(t_i - g) as FP32, or +0 when
   t_i - g < -126.
#. For a snapped vertex, ``bary_scale[i]`` is r_i with its exponent field replaced by
   e_i + s_i - g, or +0 when that is below 1 or r_i is zero.

The largest scale therefore lies in [1, 2). The interpolator normalizes the weights, so the
common factor 2^-g has no effect on the barycentrics.

Homogeneous depth plane
^^^^^^^^^^^^^^^^^^^^^^^

Depth z/w is affine in screen position on the homogeneous path too:

   z/w (sx, sy) = sum over i of c_i z_i E_i(sx, sy) / det

with the exact edge values before normalization and reduction and the signed det. Setup writes
c_i z_i as zeta_i 2^kappa_i: zeta_i = d_i = z_i * r_i and kappa_i = 0 for a snapped vertex, and
zeta_i = z_i and kappa_i = k_i for a vertex that is not snapped. The plane is anchored at the
first snapped vertex (lowest i) when there is one, and at the centre of the render area,
x_ref = 128 width and y_ref = 128 height, when there is none.

Every step below is one FP32 operation as on the screen path. cvt(n) converts an exact integer
(below 2^127 in magnitude) to FP32 with round to nearest even, zero giving +0. ldexp(v, n) is v
times 2^n exactly, except that a result of 2^128 or more in magnitude gives an infinity of v's
sign, a result below 2^-126 in magnitude gives a zero of v's sign, and a zero, infinite or NaN v
is returned unchanged.

#. rdet = recip(cvt(det)).
#. fa_i = cvt(a_i) and fb_i = cvt(b_i), with the exact a_i, b_i before normalization.
#. ga_i = fa_i * rdet and gb_i = fb_i * rdet.
#. ha_i = ldexp(ga_i, kappa_i) and hb_i = ldexp(gb_i, kappa_i).
#. ta_i = zeta_i * ha_i and tb_i = zeta_i * hb_i.
#. dzdx = (ta_0 + ta_1) + ta_2 and dzdy = (tb_0 + tb_1) + tb_2, two additions each in this
   order.
#. With a snapped anchor vertex j, x_ref = X_j, y_ref = Y_j and z_ref = d_j. Without one,
   fe_i = cvt(a_i x_ref + b_i y_ref + c_i) from the exact values before normalization,
   ge_i = fe_i * rdet, he_i = ldexp(ge_i, kappa_i), te_i = zeta_i * he_i and
   z_ref = (te_0 + te_1) + te_2.

The clamp bit is that of the screen path (every vertex has 0 <= z_i <= w_i). With a vertex
behind the eye it is clear, and the depth unit's range test on each sample stands in for near
and far clipping.

Homogeneous record
^^^^^^^^^^^^^^^^^^

Setup fills ``homog_record_t`` as follows and places it in all 1024 bits of ``record``. The list
writer fills ``state_line``.

================= ================= ===================================================
Field             Bits              Value
================= ================= ===================================================
edges[i]          120+121i:121i     Reduced, normalized a_i, b_i, c_i and tie_i (as
                                    ``edges`` of the setup output)
bbox.y1           375:363           The render area, or the empty encoding
bbox.x1           388:376
bbox.y0           401:389
bbox.x0           414:402
plane.clamp       415               Clamp bit above
plane.y_ref       439:416           y_ref above (24-bit signed)
plane.x_ref       463:440           x_ref above (24-bit signed)
plane.dzdy        495:464           dzdy above
plane.dzdx        527:496           dzdx above
plane.z_ref       559:528           z_ref above
bary_scale[i]     591+32i:560+32i   Scales from the perspective weights above
index[i]          687+32i:656+32i   Vertex index of vertex i
state_line        777:752           Zero (written by the list writer)
det_positive      778               From assembly
front_facing      779               From assembly
kind              780               ``REC_HOMOGENEOUS`` (1)
reserved          1023:781          Zero
================= ================= ===================================================

An ``edge_t`` holds from its bit 0: tie (1 bit), c (56 bits, signed), b (32 bits, signed) and
a (32 bits, signed).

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
rec_kind          REC_SCREEN (REC_HOMOGENEOUS on the homogeneous path)
record            Parameter record
edges[i]          a_i, b_i (sign-extended to 32 bits), c_i (56 bits), tie_i, after
                  normalization (and reduction on the homogeneous path)
bbox              Clamped box, or the empty encoding
================= ===============================================================

A triangle with ``homogeneous`` = 1 leaves with ``rec_kind`` = REC_HOMOGENEOUS, the
homogeneous record in all 1024 bits of ``record``, and its reduced edges and box (see below).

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

Setup takes one screen-path triangle per clock without back-pressure, and its rate target is
one triangle every two clocks. A homogeneous triangle holds setup's input for 8 clocks. The binner spends one clock per 2x2 step, and one clock on a triangle with an
empty box, so a triangle whose box covers up to four bins takes at most two clocks and a large
triangle lists up to four bins per clock. A homogeneous triangle walks the whole render area,
one clock per 2x2 step, so it takes ceil(Bx/2) x ceil(By/2) clocks whatever its coverage. The bin
test is the same on both paths, on the reduced coefficients.
