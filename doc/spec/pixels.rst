Depth, stencil and blend
~~~~~~~~~~~~~~~~~~~~~~~~

Every group from the rasterizer is depth and stencil tested once, either early, before it goes
to the fragment shader, or late, after its shaded beats have retired. Its colour beats are then
blended into the tile buffer in per-pixel submission order. All of the arithmetic below is exact
or has its rounding stated, so the depth, stencil and colour values that reach memory can be
predicted bit for bit.

Samples and coverage
^^^^^^^^^^^^^^^^^^^^

Inside a group, pixel ``p`` of quad slot ``q`` is group pixel ``4q + p``, with ``p`` = 0..3 for
(0,0), (1,0), (0,1), (1,1) inside the quad. Bit ``4p + s`` of a quad's coverage is sample ``s``
of pixel ``p``. A single-sample pass uses bit ``4p`` only, and its other coverage bits are zero.
The sample positions are those of the setup section, so sample ``s`` of the pixel at
(``px``, ``py``) in the render area sits at

   sx = 256 px + 128 + ox[s],   sy = 256 py + 128 + oy[s]

in 1/256 pixel, with ox = oy = 0 in a single-sample pass. The pixel of group pixel ``4q + p``
is px = 8 ``block_x`` + 2 ``qx`` + (p mod 2), py = 8 ``block_y`` + 2 ``qy`` + (p div 2).

Depth plane evaluation
^^^^^^^^^^^^^^^^^^^^^^

The group carries the primitive's plane (``z_ref``, ``dzdx``, ``dzdy`` in FP32, ``x_ref`` and
``y_ref`` in 1/256 pixel, ``clamp``). Each FP32 value v is first converted to a signed fixed-point
number F(v) with 72 fraction bits (``DEPTH_FIX_FRAC``):

* a finite v with \|v\| < 2^15 gives F(v) = v rounded to the nearest multiple of 2^-72, ties to
  even. Only values below 2^-49 in magnitude have bits below 2^-72, and subnormal inputs round
  to zero;
* a v with \|v\| >= 2^15, infinities included, saturates to F(v) = +2^15 or -2^15 by its sign;
* a NaN in any of the three makes every sample of the group uncovered.

This conversion belongs to the depth test and the stored depth only. The FP32 depth that the
interpolator hands to the shader converts the same coefficients differently (truncated at
2^-72 and saturated at 2^32, see Barycentrics and depth in the rasterizer section), and the
two are not meant to agree in every case.

The depth of a sample is then the exact value

   Z = F(z_ref) + F(dzdx) (sx - x_ref) + F(dzdy) (sy - y_ref)

which always fits in 114-bit two's complement with 72 fraction bits, because
\|sx - x_ref\| and \|sy - y_ref\| are below 2^24. With ``clamp`` set, Z is clamped to [0, 1].
Otherwise a sample with Z < 0 or Z > 1 is not covered, which stands in for near and far
clipping. The stored depth format is 24-bit unsigned normalized:

   D24 = floor(Z (2^24 - 1) + 1/2)

computed exactly, so Z = 1 gives 0xFFFFFF and Z = 0 gives 0.

For example a plane with ``z_ref`` = 0.5, ``dzdx`` = 2^-12, ``dzdy`` = 0, ``x_ref`` = 0 gives the
single-sample pixel (3, 0) the depth Z = 0.5 + 896 x 2^-12 = 0.71875 and D24 = 12058623.

Depth and stencil test
^^^^^^^^^^^^^^^^^^^^^^

The depth-stencil surface holds one 32-bit value per sample: depth (D24) in bits 23:0 and
stencil in bits 31:24. Each covered sample is tested on its own against the stored value of the
same sample:

1. Stencil test, when ``stencil_enable`` is set. The face is ``stencil_front`` when the
   primitive is front facing and ``stencil_back`` otherwise. The test compares
   ``ref_value & read_mask`` (incoming) with ``stored_stencil & read_mask`` by the face's
   ``func``. When stencil is disabled the test passes and the stencil is never written.
2. Depth test, when ``depth_test`` is set, compares the sample's D24 (incoming) with the stored
   D24 by ``depth_func``. When ``depth_test`` is clear the test passes.
3. The sample survives when both tests pass. A sample that fails either is removed from the
   coverage.

``compare_e`` reads as "incoming OP stored": ``CMP_LESS`` passes when incoming < stored,
``CMP_NEVER`` never passes and ``CMP_ALWAYS`` always does. The stencil operation applied is
``fail_op`` when the stencil test fails, ``zfail_op`` when it passes and the depth test fails,
and ``zpass_op`` when both pass:

================= =================================================
Operation         New stencil value (8 bits, s = stored)
================= =================================================
``SOP_KEEP``      s
``SOP_ZERO``      0
``SOP_REPLACE``   ref_value
``SOP_INCR_SAT``  min(s + 1, 255)
``SOP_DECR_SAT``  max(s - 1, 0)
``SOP_INVERT``    ~s
``SOP_INCR_WRAP`` (s + 1) mod 256
``SOP_DECR_WRAP`` (s - 1) mod 256
================= =================================================

The written stencil is ``(s & ~write_mask) | (new & write_mask)``. The depth is written with the
sample's D24 when ``depth_test`` and ``depth_write`` are both set and the sample survives. A
sample that is not covered is neither tested nor written. Depth and stencil of one sample are
read, tested and written as one step, and two groups that touch one sample do so in submission
order.

Early and late tests
^^^^^^^^^^^^^^^^^^^^

A group is tested early unless its draw has ``may_discard`` set, an earlier late group is still
pending at one of its quad locations (a quad position of its tile buffer), or it arrives with
``late`` set. The rasterizer's block gate sets ``late`` on a group whose draw tests depth or stencil
when the group's block is not yet ready for its tile (read out, cleared and, if the tile loads,
loaded), which can happen to any tile whose slot held a tile before or which loads. An early group
is tested and written before it goes to the shader, and the group port shows the coverage that
survived. A late group goes to the shader with the rasterizer's coverage less the samples outside
the depth range (those that fail the ``clamp`` rule above), and is tested when its shaded beats
retire. Its coverage is then first reduced by the shader's discard mask (a discarded pixel loses all
of its samples), then tested and written as above. The result is the coverage that blend uses for
every beat of the group. A group, early or late, whose coverage is empty when it would go to the
shader does not go there. A late group stays pending at its quad locations until its depth and
stencil write is done, so every later group at those locations is tested after it.

The outcome does not depend on which groups are early or late: a test reads the values written
by every earlier group at the same samples.

Hierarchical Z keeps a conservative depth range per 8x8 block of each tile buffer and may remove
a whole early group before its test when no covered sample could pass the depth test. It never
removes a sample that the exact test would pass, and it removes nothing when the draw's stencil
is enabled with a ``fail_op`` or ``zfail_op`` other than ``SOP_KEEP`` on either face. It is
therefore invisible in the stored values and in the coverage that the shader sees, except that a
removed group, like any group that loses all coverage, does not reach the shader.

A block's range covers the depth written since the block was last cleared for a tile. It is reset
per block when the tile buffer clears the block for the slot's next tile, at the slot's clear for
the blocks cleared at once (``clear_set_valid``) and at the mark for each later block
(``clear_mark_valid``), whether or not the new tile loads its depth. Loaded depth never enters a
range, which holds only what groups write.

Blend
^^^^^

Each retired group has one beat per render target. The beat's ``target`` is the target slot, and
the slot's ``blend_target_t`` and format apply. For every covered sample of every pixel that
the shader did not discard, blend reads the stored value of that sample, combines it with the
pixel's shaded colour (R in bits 15:0, G, B, A in bits 63:48, each FP16) and writes the channels
selected by ``write_mask`` (bit 0 R, bit 1 G, bit 2 B, bit 3 A). Channels outside the mask keep
their stored value. A single-sample pass blends sample 0 of each covered pixel.

With blending disabled the result is the converted source colour. With blending enabled each
channel gets

   result = S x Fs OP D x Fd

where S is the source, D the stored value, Fs and Fd the factors of the channel (``src_rgb``,
``dst_rgb``, ``eq_rgb`` for R, G and B, the alpha fields for A) and OP the equation.
``BEQ_MIN`` and ``BEQ_MAX`` take min(S, D) and max(S, D) and ignore the factors.

================================= ====================== ======================
Factor                            R, G, B                A
================================= ====================== ======================
``BF_ZERO``                       0                      0
``BF_ONE``                        1                      1
``BF_SRC_COLOR``                  S of the channel       S alpha
``BF_ONE_MINUS_SRC_COLOR``        1 - S of the channel   1 - S alpha
``BF_DST_COLOR``                  D of the channel       D alpha
``BF_ONE_MINUS_DST_COLOR``        1 - D of the channel   1 - D alpha
``BF_SRC_ALPHA``                  S alpha                S alpha
``BF_ONE_MINUS_SRC_ALPHA``        1 - S alpha            1 - S alpha
``BF_DST_ALPHA``                  D alpha                D alpha
``BF_ONE_MINUS_DST_ALPHA``        1 - D alpha            1 - D alpha
``BF_CONSTANT_COLOR``             C of the channel       C alpha
``BF_ONE_MINUS_CONSTANT_COLOR``   1 - C of the channel   1 - C alpha
``BF_CONSTANT_ALPHA``             C alpha                C alpha
``BF_ONE_MINUS_CONSTANT_ALPHA``   1 - C alpha            1 - C alpha
``BF_SRC_ALPHA_SATURATE``         min(S alpha, 1 - D     1
                                  alpha)
================================= ====================== ======================

C is the draw's ``blend_constant``, four FP16 values laid out like a colour. Factor codes 15 and
above act as ``BF_ZERO`` and equation codes 5 and above as ``BEQ_ADD``.

Normalized formats
''''''''''''''''''

``FMT_RGBA8`` stores R in bits 7:0, G in 15:8, B in 23:16 and A in 31:24. ``FMT_RGB10A2`` stores
R in bits 9:0, G in 19:10, B in 29:20 and A in 31:30. A channel of n bits holds an integer U in
[0, M] with M = 2^n - 1, standing for U/M. Arithmetic is exact on integers scaled to the
channel's own M.

An FP16 value c (source colour or blend constant) becomes, for a channel with maximum M,

   Q(c, M) = floor(min(max(c, 0), 1) x M + 1/2)

computed exactly, where NaN counts as 0, +Inf as 1 and -Inf as 0. Every factor and operand of a
channel is an integer in [0, M] of that channel:

* S = Q(source channel, M) and C = Q(constant channel, M);
* S alpha and C alpha used in an R, G or B channel are Q(source alpha, M) and
  Q(constant alpha, M) with the colour channel's M;
* D alpha used in an R, G or B channel is the stored alpha scaled to the channel:
  Uda x M / Ma, which is exact because Ma = 3 divides 1023 (RGB10A2 uses Uda x 341);
* 1 - X is M - X.

For ``BEQ_ADD``, ``BEQ_SUBTRACT`` and ``BEQ_REVERSE_SUBTRACT`` the exact sum
T = S Fs + D Fd, S Fs - D Fd or D Fd - S Fs is clamped to [0, M^2] and the result is

   U = floor((2T + M) / (2M))

which is T/M rounded to the nearest integer (M is odd, so there is never a tie). For example
RGBA8 with S = 200, D = 100, ``BF_SRC_ALPHA`` with S alpha = 128 and
``BF_ONE_MINUS_SRC_ALPHA``: T = 200 x 128 + 100 x 127 = 38300, U = floor(76855 / 510) = 150.

``FMT_RGBA16F``
'''''''''''''''

``FMT_RGBA16F`` stores the four FP16 channels in the colour's layout (64 bits). The source and
constant are used as they are, without clamping. Every operand and factor is converted to FP32
exactly. 1 - X is computed in FP32 with round to nearest even, and min(x, y) is x when x < y
and y otherwise. Each product is rounded to FP32 with round to nearest even, the sum or
difference of the two products is rounded to FP32 likewise, and the result is rounded to FP16
with round to nearest even,
producing subnormals and infinities as IEEE 754 does. ``BEQ_MIN`` gives S when S < D and D
otherwise, ``BEQ_MAX`` gives S when S > D and D otherwise, as FP32 comparisons (a NaN compares
false, and -0 equals +0). A NaN result of any channel is stored as 0x7E00. With blending disabled
the source FP16 bits are stored unchanged.

Fast clear
^^^^^^^^^^

An attachment with load operation ``LOAD_CLEAR`` starts a tile at its clear value without
memory traffic. ``clear_color`` holds the value in the target's stored format: bits 31:0 for
``FMT_RGBA8`` and ``FMT_RGB10A2``, all 64 bits for ``FMT_RGBA16F``. ``clear_depth`` and
``clear_stencil`` give the depth-stencil value. The tile buffer reads as the clear value until a
sample is written, and a write of some samples of a cleared quad keeps the clear value in the
others.

MSAA resolve
^^^^^^^^^^^^

A 4x resolve averages the four samples of a pixel per channel. A normalized channel gives
floor((U0 + U1 + U2 + U3 + 2) / 4). An ``FMT_RGBA16F`` channel converts the four samples to FP32,
computes (x0 + x1) + (x2 + x3) with each addition rounded to nearest even, multiplies by 0.25
(exact) and rounds to FP16 with round to nearest even. A NaN result is stored as 0x7E00.

Tile buffer organisation
^^^^^^^^^^^^^^^^^^^^^^^^

This layout is internal and not visible at the ports. Each of the two tile buffers has four
colour banks of 256 words and four depth banks of 64 words, 512 bits each, and holds the tiles of
its tile slots (see Tile slots in the tile scheduling section). A quad of the tile lives in bank
``{qy[0], qx[0]}`` (its quad slot in a group) at quad index ``q = {block, qy[1], qx[1]}``, where
``block`` is the block of the buffer. It is the tile's row-major block index k with the bits of
tile slot n in the block bits that the tile and its layers leave free:

========== ====== =====================
Tile size  Deep   Block of the buffer
========== ====== =====================
32x32      no     k
32x16      no     {n[1], k[2:0]}
32x16      yes    k
16x16      no     {n[2:1], k[1:0]}
16x16      yes    {0, n[1], k[1:0]}
========== ====== =====================

A layout is deep when the tile has more than four colour layers (below). Because the enabled
targets of a pass are always slots 0 to n-1 (a pass that enables a target after a disabled one
is rejected with ``CFG_ERR_FORMAT``), the layer count is n at 1x and the sum of the first n
targets' layers at 4x. For example, block 1 of a
tile in slot 5 of a 16x16 pass that is not deep is block 9 of buffer 1, and its quads have
indices 36 to 39. Groups carry this block in ``block_in_tile``. A word holds the quad's four
pixels in 32-bit lanes, lane ``4p + k``.

The depth word of a quad is at address ``q``, with sample ``s`` of pixel ``p`` in lane
``4p + s`` (lane ``4p`` in a single-sample pass). Colour is split into layers of one word per
quad:

============= ============================================= ====================================
Samples       Layer of target slot t                        Lane of sample s, pixel p
============= ============================================= ====================================
1             t                                             4p, and 4p + 1 for the upper half of
                                                            RGBA16F
4             b(t) + s div 2 for RGBA16F, b(t) otherwise,   4p + 2(s mod 2) (+1 for the upper
              with b(t) = sum over slots u < t of 2 for     half) for RGBA16F, 4p + s otherwise
              RGBA16F and 1 otherwise
============= ============================================= ====================================

A 4x pass is laid out counting every slot below t, enabled or not, so its enabled targets must
fit the tile's bytes per pixel with those slots counted. The colour word address is
``{layer[1:0], q[5] | layer[2], q[4] | layer[3], q[3:0]}``. A tile has at most eight layers, and
a deep tile is at most 32x16, so layer bit 2 takes block bit 3, which the table above leaves at
zero, and the layer bits never meet quad or slot bits that are in use.

Each word of each buffer has a fast-clear bit. Clear values are held per tile slot, in two sets a
slot (see Slot hand-off in the surfaces section). Within a set the colour values are held per clear
part, the top three bits of a colour word address (``TB_CLEAR_PARTS`` = 8), and each part holds the
clear value of the target that owns its layer. In a layout that is not deep, address bit 5 is a quad
bit (32x32) or a slot bit, so parts 2l and 2l + 1 both hold layer l. Only in a deep layout does part
2l + 1 hold layer l + 4. For example a 4x pass in 32x16 tiles with RGBA16F targets in target slots 0
and 1 keeps target 0 in layers 0 and 1 (clear parts 0 to 3) and target 1 in layers 2 and 3 (parts 4
to 7). A deep 4x pass with four RGBA16F targets keeps targets 0 and 1 in parts 0, 2, 4 and 6 and
targets 2 and 3 in parts 1, 3, 5 and 7. Setting a slot's clear latches its values and marks every
word of the slot's blocks in the parts in use (every depth word of those blocks for depth). Blocks
that the store has not read out yet are left out and marked later under the slot's last clear. A
read of a marked word returns the clear value of its slot and set in every lane, and the first write
to it merges the written lanes with the clear value and unmarks it.