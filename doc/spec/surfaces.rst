Surfaces, tile loads and stores
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The resolve unit moves tiles between the tile buffers and the pass's surfaces in memory. It
loads or clears a tile's slot before the rasterizer starts on the tile, and stores the tile
block by block once the tile's last group has been issued, overlapping the shader's drain. Loads
use memory client 3 and stores client 4, always in whole 64-byte lines. A store writes only the
bytes of pixels inside the render area, through the byte strobes, and a load reads only lines
that hold at least one pixel inside the render area.

Surface layouts
^^^^^^^^^^^^^^^

Surfaces are linear. Pixel (x, y) is counted from the render-area origin, so the surface's first
byte is pixel (0, 0). B is the bytes per pixel of the format: 4 for ``FMT_RGBA8`` and
``FMT_RGB10A2``, 8 for ``FMT_RGBA16F``. Values are little-endian, with the bit layouts of the
pixel section.

=================================== ============================================================
Surface                             Byte address
=================================== ============================================================
Colour target (resolved or 1x)      base + y x pitch + x x B
Colour multisample, sample s        ms_base + y x 4 x pitch + x x 4 x B + s x B
Depth-stencil, single sample        base + y x pitch + 4 x
Depth-stencil, 4x, sample s         ms_base + y x 4 x pitch + 16 x + 4 s
=================================== ============================================================

``base``, ``ms_base`` and ``pitch`` are the attachment's own fields in ``pass_state_t``, all
multiples of 64. The multisample surface keeps a pixel's four samples next to each other and
its rows four pitches apart. Depth and stencil share one 32-bit value per sample (depth in bits
23:0, stencil in 31:24). A 4x pass keeps depth and stencil only in the multisample depth surface.

Rendered tiles
^^^^^^^^^^^^^^

A TCMD_RENDER first prepares its tile slot. Each enabled colour target and, when enabled, the
depth-stencil attachment starts as follows:

=================================== ============================================================
Case                                The attachment's samples in the tile buffer
=================================== ============================================================
``touched`` set                     Loaded from memory
``LOAD_LOAD``                       Loaded from memory
``LOAD_CLEAR``                      Fast cleared to the clear value
``LOAD_DONT_CARE``                  Fast cleared to the clear value, without memory traffic
=================================== ============================================================

A load reads the colour target surface in a single-sample pass and the multisample surface in a
4x pass, and the depth-stencil surface that holds the pass's samples. A depth-stencil attachment
that is not enabled starts at ``clear_depth`` and ``clear_stencil`` and is never loaded or
stored.

Tile loads
^^^^^^^^^^

The resolve unit takes tile commands in order into a load stage, which runs ahead of the slot
hand-off described below. A TCMD_RENDER joins the hand-off queue when its walk starts, so a tile can
be handed its slot while its own load is still being walked, and the hand-off never waits for a line
of that load. A load that needs more lines than the line RAM holds (256 lines of colour in a 4x
32x32 RGBA8 tile) therefore finishes, because its early lines are scattered and give their credits
back. A load is walked one row of blocks at a time (four rows in a 32x32 tile, two otherwise), every
loaded attachment of a row before the next row, so the lines come in about the order in which the
store reads the slot's previous tile out. The walk of a TCMD_RENDER that loads starts once all of
the following hold:

* the walk of the previous tile that loads has ended, so reads are issued in tile order;
* the previous TCMD_RENDER of the same slot has been handed the slot, which is seen at the
  ports as its ``clear_set_valid_o`` pulse with that slot in ``clear_set_slot_o``;
* in a job that continues a pass (``first_of_pass`` clear), every store of the same tile by the
  earlier jobs has been acknowledged on B, and in the first job of a pass, every store of the
  earlier jobs.

After reset the first TCMD_RENDER of each slot has no previous tile there, so its walk waits only
for the walk before it and for the earlier stores that it must follow. A TCMD_EMPTY is not a tile
that loads in this order. Its streamed resolve reads (tags 192 to 207) take no credit of the line
RAM and may be issued before or after the load reads of other tiles, because they read no common
line. The load of a tile is therefore normally issued while the previous tile of its slot is
still being rendered. Reads are issued in walk order, each as soon as the load's line RAM has room
for its data. The RAM holds 192 lines and counts them as credits. A line takes a credit in the
clock in which its read request is issued and gives it back once it has been written into the tile
buffer, so at most 192 load lines are between request and write at any time. Nothing else holds a
read back, and no line is dropped or read twice.

A loaded line waits in the line RAM and is written into the tile buffer (scattered) once its tile
has been handed its slot and both blocks of the line's block pair are prepared for that tile (see
slot hand-off). Each line carries a generation bit of its slot, which flips at every hand-off of the
slot, so a line that arrives while the slot's previous tile still holds the slot waits for its own
tile. Colour lines and depth-stencil lines are scattered by two engines, each through its own side
write port of the tile buffer, so a tile that loads both is written at up to 64 B/clk. Each engine
scatters its lines in the order in which their reads were issued, so a line whose data or block is
late holds back the later lines of its engine.

Block k of a tile is loaded once the walk of its block row has ended and every line walked for block
k has been scattered. A line that holds pixels of both blocks of a pair (16 pixels of 4 bytes)
counts for both. ``block_ready_o[buffer][b]`` is kept per block b of the buffer (the block that
groups carry in ``block_in_tile``). It is high when block b is prepared and loaded for the tile that
was last handed the slot that covers it, so the first groups of a loading tile go as soon as their
own blocks have landed, while later block rows are still being loaded. No load writes a block after
it has been reported ready. ``block_ready_o`` is decoded from registers and rises at the earliest in
the clock after the last load line of the block has been written, so a group that reads the block
sees the loaded words. The store takes the next tile of a slot only when ``block_ready_o`` is high
for every block of the slot, so a tile that loads is stored only after every line of its load has
been written into the tile buffer.

``tile_loaded_o[slot]`` pulses once per TCMD_RENDER, from a register, in the clock after the
tile's ``clear_set_valid_o`` pulse, whether the tile loads or not. From then on the tile owns the
slot's blocks, and its groups wait block by block as described under slot hand-off. The rasterizer
may have started the tile before the pulse, one tile ahead of the slot (see the rasterizer).

Tile stores
^^^^^^^^^^^

Once the tile's last group has been issued (``tile_issued_i[slot]``), the tile is stored in pairs of
horizontally adjacent 8x8 blocks, block ``2k`` with block ``2k + 1`` of the tile's row-major block
order (tiles are 16 or 32 pixels wide, so every block has a partner). A pair may be stored once
``block_busy_i`` of the slot's buffer is low for both of its blocks, which means every group of the
tile in them has committed its colour (groups of the slot's next tile that the scoreboard holds are
not counted, see Retire in the raster section). Among the pairs that may be stored, the pair that
holds the block the rasterizer's current group enters while that block is not ready goes first, and
otherwise the lowest, so pairs leave in the order they drain and the next tile of the slot gets the
block it needs first. That block comes in on ``gate_wait_i``, with the buffer on ``gate_buffer_i``
and the buffer's pair (``block_in_tile`` without its low bit) on ``gate_pair_i``, and is registered
in the unit. The line requests of a pair follow those of the pair before it without a gap, so a tile
whose blocks have drained is stored at 32 B/clk. What is stored depends on the job:

==================================== ===========================================================
Job and attachment                   Stored to
==================================== ===========================================================
Partial render, colour target        Every sample: the target surface in a single-sample pass,
                                     the multisample surface in a 4x pass
Partial render, depth-stencil        Every sample, whatever its store operation
Last render, ``STORE_NONE``          Nothing
Last render, ``STORE_RESOLVE``       The target surface, resolved in a 4x pass
Last render, ``STORE_SAMPLES``       The target surface in a single-sample pass, the
                                     multisample surface in a 4x pass
Last render, ``STORE_BOTH``          Both of the above (once in a single-sample pass)
Last render, depth-stencil           Every sample with ``DEPTH_STORE_STORE``, nothing with
                                     ``DEPTH_STORE_DISCARD``
==================================== ===========================================================

A job is a partial render when ``partial`` is set in its ``job_t`` and the last render otherwise.

Slot hand-off
^^^^^^^^^^^^^

A slot is handed to its next tile at its tile's marker, while the tile still drains and long
before its store has finished. The blocks of a slot are the blocks of its buffer that its tile
covers (see Tile buffer organisation in the pixel section). A block is read out when every surface
line of its pair has been read from the tile buffer, which happens before the lines are written to
memory. Until then the block still holds the stored tile's samples.

The slot is freed when all of the following hold:

* ``tile_issued_i[slot]`` is high, so the marker of the slot's tile has been issued.
* The tile before it in the slot has been read out in every block of the slot.
* The tile's own clear has reached every block of the slot, and every line of its load has been
  written.

In the clock after that, ``tile_issued_clear_o[slot]`` and ``slot_free_o[slot]`` pulse once each
from registers, and the slot may be handed to its next TCMD_RENDER. The resolve unit lowers the
scoreboard's marker count at the hand-off and keeps the freed tile's marker itself until the store
takes the tile. The next tile's marker may already be counted, when that tile started ahead of the
slot, or may follow within a few clocks, when the tile has no group. The second condition keeps at
most two tiles in a slot that touch its words, the one being read out and the one being rendered,
which is what the two clear-value sets and the one load generation bit of a slot allow. For example, tile A's marker hands its slot
to B. If B is empty, B's marker follows at once, but the slot goes to C only once A has been read
out, since C's clear would otherwise take the clear set that A's words still read as.

From the hand-off until its pair is read out, every block of the freed tile counts as not read
out, whether or not it has drained. The store takes a tile whose slot has been freed, in command
order, waits for each pair of blocks to drain and reads it out, so a slow write path holds back
the next tiles of every slot.

Lines with no pixel inside the render area are skipped, and a line that reaches past its edge
is written with strobes for the inside pixels only. A pair whose lines all lie outside the area,
or a pair of a tile that stores nothing, has no line to read. It is read out once it has
drained and the pairs taken before it are read out. In a 1920x1080 pass of 32x32 tiles, for
example, blocks 12 to 15 of the bottom tile row lie below line 1080. Pairs 6 and 7 read no
line, and each is read out as soon as it has drained and the pairs taken before it are read out.

The resolve unit hands a slot to its next TCMD_RENDER in command order, once the slot has been
freed by a ``slot_free_o`` pulse since its previous tile was handed it. A tile whose slot layout
differs from that of the previous tile handed a slot of the same buffer also waits until every
block of the buffer is read out, every slot of the buffer is free and no load line of the buffer
is in flight, because its words may overlap those of several older slots. This wait is taken
before the tile's load is walked, so its lines never share a block's load count with an older
layout. After reset every slot is free.
At the hand-off the tile's clear values are written (``clear_set_valid_o``, with the slot in
``clear_set_slot_o``), and the tile is then prepared as follows:

==================================== ===========================================================
Next tile                            Preparation
==================================== ===========================================================
Another slot layout than the         Cleared whole at once
previous tile in its buffer
Same slot layout                     Fast cleared at once in the slot's blocks already read
                                     out, and in each other block as soon as it is read out
==================================== ===========================================================

A block is prepared when it is read out and the new tile's clear has reached it. A block that is
read out is normally fast cleared by a mark (``clear_mark_valid_o``, with the slot in
``clear_mark_slot_o``) in the next clock and is prepared in the clock after the mark. A clear of
a new tile or a mark of another slot can delay the mark by a clock. A load never writes a block
that the store has not read out yet, nor a block of a tile that has not been handed its slot.

No group waits for its block at the rasterizer. Every group goes on to the shader, and the
scoreboard holds a group issued before its block is ready until the block is ready (see Retire in
the raster section). A group whose draw state tests depth or stencil and whose block is not ready
when it passes the rasterizer is tested late (see Early and late tests in the pixel section), so
its depth and stencil test reads the block only after the block is ready. For example, at a shader
latency of 120 clocks the store of the slot's previous tile may still be reading blocks 12 to 15
when the next tile's first depth-tested groups arrive in block 0. Those groups are tested early,
and a group that arrives in block 12 is tested late and goes on without holding back the groups
behind it.

During the overlap the store reader and the depth and blend of the tiles rendering in the
buffer share the buffer's read and write ports. Depth and blend always win a port of the buffer
they name, and the store reader is granted the port in clocks that they leave it free.
Hierarchical Z uses no clear value. Its range of a block is reset when the block is cleared for
its next tile (see Early and late tests in the pixel section), not at the new tile's first group,
because the old tile may still write the slot's blocks that the new tile has not reached.

After reset every block is read out and ready, no slot holds a stored tile and no mark is owed. A
reset during a store drops the store, and the first tile after reset in each slot is prepared as a
whole. A reset during a load drops the walk, every credit and every line in the line RAM, and the
commands that the resolve unit holds, with their entries in its order table. The line RAM's contents
are never read before a response after the reset has written them, and responses to reads issued
before the reset must not arrive afterwards, as stated for the block.

The tile buffer keeps two sets of clear values per slot, colour and depth-stencil alike, and
every fast-cleared word names its set. A clear writes the set that the slot's previous clear did
not use, so the words that the stored tile left at its clear value still read as that value while
the store reads them. Which set the first clear after reset uses is not visible outside the tile
buffer. Two sets suffice, because the slot is freed for a third tile only after every block of
the first has been read out. The sets are kept
per slot and not per buffer because the slots of one buffer can hold tiles of passes with
different clear values.

Empty tiles
^^^^^^^^^^^

A TCMD_EMPTY takes no tile slot. The resolve unit streams what the tile needs from memory to
memory or writes clear values. A partial render needs nothing for an empty tile. In the last
render:

==================================== ===========================================================
Case                                 Work per enabled attachment
==================================== ===========================================================
``touched`` set, 4x, colour target   The multisample surface is read, resolved and written to
with ``STORE_RESOLVE`` or            the target surface
``STORE_BOTH``
``touched`` set, anything else       Nothing, memory already holds the tile
Untouched, ``LOAD_CLEAR``            Every surface that the store operation names is written
                                     with the clear value, as a rendered tile without
                                     primitives would be
Untouched, ``LOAD_LOAD``, 4x,        The multisample surface is read, resolved and written to
colour target with ``STORE_RESOLVE`` the target surface
or ``STORE_BOTH``
Untouched, anything else             Nothing
==================================== ===========================================================

A resolved clear value is the resolve of four samples at the clear value, which is the clear
value itself except that an ``FMT_RGBA16F`` NaN becomes 0x7E00.

Ordering and completion
^^^^^^^^^^^^^^^^^^^^^^^

The resolve unit takes tile commands in order. A job that continues a pass (``first_of_pass``
clear) has the surfaces and the tile grid of the job before it, so the unit issues no load and
no store of a tile of such a job until every store of the same tile by the earlier jobs has
been acknowledged on B. Its loads and stores of other tiles do not wait for those stores. A job
that starts a pass issues no load and no store until every store of the earlier jobs has been
acknowledged. A tile's load therefore never overtakes an earlier job's store of the same lines,
two stores to one line from different jobs reach memory in job order, and a resumed partial
render loads what the job before it stored. Within one job the surfaces of a pass must not
overlap, and tiles never share a line, so the order of a job's own loads and stores is free.
The loads of a tile are issued before the stores of earlier tiles of the same job, as a rule
before the stores of the previous tile of its slot and of the tiles that came after that one.

``job_stored_o`` pulses, with the job's slot in ``job_stored_slot_o``, once the command whose
tile has ``last_of_job`` set has been carried out and every store of the job has been
acknowledged. A read or write response with ``SLVERR`` or ``DECERR`` does not stop the tile. A
failed load leaves the returned data in the buffer, and the memory switch records the error.
