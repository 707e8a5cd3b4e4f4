Rasterizer
~~~~~~~~~~

The rasterizer takes the fetcher's primitive stream one tile at a time. For each primitive it
rebuilds the three edges from the record's vertices (screen path) or takes them from the record
(homogeneous path), walks the 8x8-pixel blocks of
the tile that the primitive's box touches, tests every sample of every quad exactly, and hands
the depth unit one group of up to four covered quads per clock. The groups of a tile are
followed by one marker group that tells the scoreboard that the tile has been fully issued.

Tiles and primitives
~~~~~~~~~~~~~~~~~~~~

A tile of size W x H (32x32, 32x16 or 16x16 pixels, from ``tile_size``) has its origin at pixel
(W * tx, H * ty). It holds W/8 by H/8 blocks, and the block with column u and row v inside the
tile is block v * W/8 + u of the tile. Its screen block coordinates are
``block_x`` = W/8 * tx + u and ``block_y`` = H/8 * ty + v. Groups carry the block of the tile's
buffer instead, ``block_in_tile`` = ``slot_block(layout, tile.slot, v * W/8 + u)``, which places
the slot's bits in the block index where the tile size and layer count leave it free (see the
tile buffer organisation in the pixel pipeline section).

The rasterizer takes ``BK_TILE_BEGIN`` at once and sets up and walks the tile's primitives, but
the tile's first group, or its marker group when the tile has none, waits until the tile may
start. For each slot the rasterizer counts the ``tile_loaded`` pulses less the tile starts. A
pulse may come before or after its tile's start, and at most three come ahead of the slot's
starts, so the count lies between -1 and 3. A tile may start when the count of its slot is
positive, or when it is zero and the previous tile of the same slot started in the same layout
run. A layout run is the sequence of tile starts since the last start of a tile with another slot
layout (tile size and deep flag), and reset ends it. The first tile of each slot after reset and
after every change of layout therefore waits for its own pulse, and at most one tile per slot
starts ahead of its pulse. Groups of earlier tiles are not held up by this wait.

A ``BK_PRIM`` with a screen or a homogeneous record is rasterized against the current tile, and
both kinds go at the same rate. A ``BK_PRIM`` with ``read_error`` set produces nothing (the
fetcher never sends one). ``BK_TILE_END`` produces the tile's marker group.

Coverage
~~~~~~~~

The edges, tie bits, sample positions and the inside test are those of the triangle setup
section. For a screen record the edges are computed again from ``vx``, ``vy`` and
``det_positive`` of the record. For a homogeneous record they are the record's ``edges``
(reduced and normalized), used as they are. A sample counts
only when its pixel lies inside both the tile and the render area [0, width) x [0, height), with
width and height from the tile descriptor. In a single-sample pass only the pixel centre is
tested. In a 4x pass the four sample positions are tested and the centre is not.

Coverage of quad (qx, qy) of a block is 16 bits. Pixel p of the quad is (p mod 2, p div 2)
inside the quad, so p0 = (0,0), p1 = (1,0), p2 = (0,1) and p3 = (1,1). Bit 4p + s is sample s of
pixel p. In a single-sample pass bit 4p is the pixel centre and bits 4p + 1 to 4p + 3 are zero.
A quad is covered when any of its bits is set.

Traversal and group order
~~~~~~~~~~~~~~~~~~~~~~~~~

The primitive's pixel box is the box of the triangle setup section (with m = 96 in a 4x pass
and 0 otherwise) for a screen record, and the record's ``bbox`` for a homogeneous record,
clamped to the tile and to the render area. An empty ``bbox`` (x0 > x1 or y0 > y1) gives an
empty box. The rasterizer visits the blocks
of the tile that meet the clamped box in row-major order (left to right, then top to bottom).
A primitive whose clamped box is empty produces nothing. A block with no covered quad produces
no group.

The 16 quads of a block fall into four parity classes, class {qy[0], qx[0]}, each of four quads.
Within a class, quads are taken in row-major order. A block with covered quads produces
n groups, where n is the largest number of covered quads in any one class. Group k (k = 0 to
n - 1) holds in slot i the k-th covered quad of class i, and slot i is empty when class i has
k or fewer covered quads. For example, a block whose covered quads are (0,0), (1,0), (2,0) and
(0,1) gives two groups: group 0 holds (0,0) in slot 0, (1,0) in slot 1 and (0,1) in slot 2, and
group 1 holds (2,0) in slot 0.

Groups leave in primitive order, and within a primitive in block order and then group order. So
for every quad location, groups come in the order of the tile's list. The depth unit and the
interpolator keep this order, so the group port shows the same sequence, less the groups that the
early test leaves with no covered sample.

Group fields
~~~~~~~~~~~~

Every group that the rasterizer emits has these fields. The block gate between the rasterizer and
the depth unit may set ``late`` (see Early and late tests in the pixel section), and the depth unit
later sets ``late`` and ``tag``, and may clear quads and coverage bits.

================= ================================================================================
Field             Value
================= ================================================================================
slot              ``tile.slot``; the group's tile buffer is ``slot[0]``
block_x, block_y  Screen block coordinates (pixels 8 * block_x to 8 * block_x + 7 in x)
block_in_tile     Block of the buffer: the row-major block index inside the tile with the
                  slot's bits placed as above
tile_last         Zero (one only in the marker group)
msaa4             ``tile.msaa4``
targets, formats  ``tile.targets`` and ``tile.formats``
quad[i].valid     Slot i holds a quad
quad[i].qx, qy    Quad position inside the block, 0 to 3 each (pixel x = 8 * block_x + 2 * qx)
quad[i].coverage  Coverage bits as above; zero when the slot is empty
edge_at_block[i]  E_i at the centre of the block's first pixel, (2048 * block_x + 128,
                  2048 * block_y + 128), exact, after normalization (and reduction)
edge_a, edge_b    a_i and b_i after normalization (and reduction)
plane             Screen record: ``z_ref``, ``dzdx``, ``dzdy`` and ``clamp`` from the record,
                  ``x_ref`` = vx[0] and ``y_ref`` = vy[0]. Homogeneous record: the record's
                  ``plane`` as it is
bary_scale        From the record
index             From the record
front_facing      From the record
state             From the ``BK_PRIM`` token
late, tag         Zero (the block gate may set ``late``, see above)
================= ================================================================================

An empty slot has every field zero. Since E_i is affine, E_i at the centre of pixel
(8 * block_x + x, 8 * block_y + y) is edge_at_block[i] + 256 * x * a_i + 256 * y * b_i.

The marker group of a tile has ``tile_last`` = 1, no valid quad, and ``slot``, ``msaa4``,
``targets`` and ``formats`` from the tile. Every other field is zero. It follows every group of
its tile and comes before any group of the next tile. Every tile gets exactly one marker, even
when it produced no group.

Barycentrics and depth
~~~~~~~~~~~~~~~~~~~~~~

The interpolator adds FP32 barycentrics b1, b2 and depth to every pixel of every valid quad of a
group, including pixels without coverage, so that the shader can take derivatives. Pixel p of
slot q is pixel 4q + p of the group port. Pixels of empty slots are all zero. Groups keep their
order and every other field passes unchanged.

For a pixel centre (sx, sy), with E_i its exact edge value from the line above:

#. e_i = E_i converted to FP32 with round to nearest even, for i = 0, 1, 2. On the homogeneous
   path E_i is the value of the reduced edge, which stays below 2^57 in magnitude.
#. W_i = e_i * bary_scale_i.
#. s = (W_0 + W_1) + W_2, two additions in this order.
#. r = recip(s).
#. b1 = W_1 * r and b2 = W_2 * r.

Each step is one FP32 operation of the FP32 arithmetic section. b1 and b2 are not bit exact
against a model. For every pixel whose centre is inside the triangle (every E_i >= 0) and every
W_i a normal number, they are within 2^-14 of W_i / (W_0 + W_1 + W_2) evaluated in double
precision from the same integers E_i and the same bary_scale values. The bound holds on both
paths. Elsewhere the steps are the
same and no bound is given, so helper pixels far outside a triangle can get large values,
infinities or NaN.

Depth is bit exact. Each plane coefficient c (``z_ref``, ``dzdx``, ``dzdy``) is first turned
into a fixed-point number F(c) with 72 fraction bits: a subnormal or zero c gives 0, otherwise
F(c) is c truncated toward zero to a multiple of 2^-72, and a c with a magnitude of 2^32 or more
gives sign(c) * (2^32 - 2^-72). The exact value

   Z = F(z_ref) + F(dzdx) * (sx - x_ref) + F(dzdy) * (sy - y_ref)

is rounded once to FP32 with round to nearest even (Z = 0 gives +0, and Z is never small
enough to be subnormal). When ``clamp`` is set, a negative result becomes +0 and a result above
1.0 becomes 1.0.

This conversion is used for the depth at the group port only, which the shader reads at pixel
centres. The depth test works on the same three coefficients but converts them by a rule of its
own (rounded to 2^-72 and saturated at 2^15, see Depth plane evaluation in the depth, stencil
and blend section) and evaluates them at sample positions. Neither value is derived from the
other, and they can differ for a coefficient of 2^15 or more in magnitude or one below 2^-49.
No group port depth is defined for a NaN coefficient, because the depth unit removes every
sample of such a group, so it never reaches the interpolator.

Scoreboard
~~~~~~~~~~

The scoreboard gives each group a sequence tag, holds the shaded beats that come back in any
order, and retires the groups so that, at every quad location of either tile buffer, groups
reach the late depth test and blend in the order in which they were issued. A quad location is
one quad of one buffer: (``slot[0]``, block_in_tile, qx, qy).

Tags and holding slots
~~~~~~~~~~~~~~~~~~~~~~

There are 128 tags and 128 holding slots of one beat each (16 colours and a discard mask). The
depth unit takes a tag and reserves ``targets`` slots together when it admits a group
(``tag_take`` with ``tag_take_targets``). ``tag_avail_o`` and ``tag_o`` offer the next free tag,
and ``slots_free_o`` is the number of slots not reserved. Both are registered and show a take one
clock later. Tags are handed out in an order that the testbench must not rely on. A tag that is
taken and then given back through ``tag_free`` (a group that lost all coverage) returns with its
reservation, without being issued.

A group is in flight from its issue until the last beat of its retire is handed over. From the
next clock its slots count as free again and its tag is back in the free list.

============== ===================================================================================
Output         Meaning
============== ===================================================================================
tag_avail_o    A free tag is offered
tag_o          The offered tag
slots_free_o   Holding slots not reserved, 0 to 128
block_busy_o   Per buffer and block of the buffer: groups issued and not yet committed by blend,
               leaving out the held groups of each generation the block is not ready for
tile_issued_o  Per slot: the marker of the slot's loaded tile is counted (see Issue)
group_issued_o One clock pulse for each issued group that is not a marker
busy_o         Any group is in flight
============== ===================================================================================

Issue
~~~~~

The depth unit reports each group on ``issue`` in the cycle it sends it toward the shader, and
each marker group there too. The scoreboard never stalls issue. A non-marker group becomes in
flight with its ``tag``. Its quad locations, ``targets`` and the whole group are recorded, and
its block's count rises. A group's generation is the number of markers of its slot issued before
it, modulo two, counted from reset.

Each slot has a marker count that a marker raises and ``tile_issued_clear`` lowers. When both
happen on one slot in the same clock the count is unchanged. The count can reach two, because a
tile that started ahead of its slot may issue its marker before resolve takes the previous tile's
marker off at the hand-over. A third marker without a clear in the same clock, and a clear at a
count of zero, are not allowed.

A marker's generation is that of the groups of its tile. ``tile_issued_o[slot]`` is high when the
count is not zero and the registered generation of the slot (see Retire) equals the generation of
the oldest marker counted, which is the slot's next group generation minus the count, modulo two.
A marker counted before its tile is loaded is therefore reported only from the clock after
``slot_gen_i`` shows the load, and so is the marker of a tile that started ahead once the slot has
been handed over to it. This keeps resolve from handing the slot on before the scoreboard can
release the tile's held groups.

The per-block count of (``slot[0]``, block_in_tile) falls when blend reports the group's commit, not
at retire, so a block is never stored while a retired group is still on its way to the tile
buffer.

Shaded returns
~~~~~~~~~~~~~~

``ret_ready_o`` is high whenever the scoreboard is out of reset. A beat (tag, target) is kept
when the tag is in flight, target is below the group's ``targets``, that target has not come
back before, and the group's retire has not started. It is written to a free holding slot. The
discard mask of the first beat to come back for a tag is the group's discard mask. Any other beat
is dropped and reported with a one-clock ``tag_error_valid_o`` pulse and its tag on
``tag_error_o``, two clocks after it was taken.

Retire
~~~~~~

A group is complete when all ``targets`` beats have come back. A complete group may retire when,
at each of its quad locations, every group issued earlier at that location has started its
retire. So at each location, groups retire in issue order, while groups at disjoint locations
retire in any order. The oldest group in flight that is not held can always retire, so the
scoreboard cannot deadlock, and its retire output never waits for a tag, a slot or any other input
than ``retire_ready_i`` and, for a held group, its block's ready report.

``block_ready_i`` is the resolve unit's ready report per buffer and block (``block_ready_o``).
``slot_gen_i`` is, per slot, the generation of the tile last reported loaded, which flips at each
``tile_loaded`` pulse and is all ones after reset. The scoreboard registers both. A block is ready
for a group when its report is high and ``slot_gen_i`` of the group's slot equals the group's
generation. A group issued into a block that the registered report and generation do not make
ready for it is held. A held group does not retire, even when it is complete, until a clock in
which the registered report of its block is high and the registered generation of its slot
equals its own. All held groups of one generation in a block are released in that clock. The
groups that wait for it at its locations keep their order behind it. So when a block becomes
ready, the held groups of the tile that owns the slot are released, and those of a tile that
started ahead stay held until the slot is loaded for that tile.

Held groups are counted per block and generation. ``block_busy_o`` of a block is high when the
block's count of groups in flight differs from the sum of its held groups of each generation that
the block is not ready for by the current ``block_ready_i`` and ``slot_gen_i``. The store of the
tile before therefore never waits for the held groups of a later tile, and held groups count from
the clock their block is ready for them. Held groups of two slots must never share a block.

A retiring group sends one ``retire_t`` beat per target, targets 0 to ``targets`` - 1 in order,
back to back at up to one beat per clock. Each beat carries the group as issued, the target
index, the target's colours, the group's discard mask, ``first`` on target 0 and ``last`` on
the last target.

Reset
~~~~~

Reset frees every tag and slot and clears every count and bit. The registered block reports
reset to high, the registered slot generations to all ones and every group generation to zero,
so a group issued before ``slot_gen_i`` of its slot first changes is held. Groups in flight are
forgotten, and a beat that comes back after reset for a tag that is no longer in flight is reported as a
tag error.
