Dormouse-TBR microarchitecture
==============================

Dormouse-TBR works in two halves that overlap across render passes. The front end bins pass N+1
into per-bin lists in memory while the back end renders pass N from the lists it was handed
earlier. A memory switch joins the five memory clients to the two AXI ports, and an APB register
file holds the registers. Everything runs on ``clk_i`` at 320 MHz. This document is for the
designers; what the ports and memory show is in the interface specification.

.. code-block:: text

   APB ──> dm_regs                                  AXI4 x2 (256b) <──> dm_mem_switch
                                                                     ^  ^  ^  ^  ^
   command ring ──> dm_cmd ──> dm_pa ──> dm_setup ──> dm_binner ──> dm_list_writer
                       vertices ─┘                                      │ job queue (2)
                                                                        v
   dm_tile_sched ──> dm_tile_fetch ──> dm_raster ──> dm_depth (early, HiZ) ──> dm_interp ──> groups
                                                        ^ tags                              │
   shaded returns ──> dm_scoreboard (hold, order) ──> dm_depth (late) ──> dm_blend          │
                                                     dm_tile_buffer x2 <──> dm_resolve      v
                                                                                        shader

Units
-----

================ ================================================================ =====================
Module           Job                                                              Rate
================ ================================================================ =====================
dm_cmd           Fetches the command ring (client 0), parses packets, validates   1 dword/clk
                 passes, starts draws
dm_pa            Lists, strips and fans with restart, rejection, guard band,      2 vertices/clk in
                 snapping, orientation and culling
dm_setup         Edge equations, tie bits, bounding box, depth plane, barycentric 1 triangle/clk
                 scales, parameter record
dm_binner        Exact edge-against-bin test over the bounding box                4 bins/clk
dm_list_writer   Records, chunked lists, tail table, write combining, header      4 hits/clk
                 dump, partial renders, job queue (client 1)
dm_tile_sched    Tile order, tile slot allocation, touched bits, load and store   1 tile/clk
                 decisions
dm_tile_fetch    Lists, records and state records eight tiles ahead, reorder by   1 primitive / 2 clk
                 tag (client 2)
dm_raster        Per-tile edge setup, 8x8 block then quad traversal, groups       1 group/clk
dm_depth         Hierarchical Z, early and late depth and stencil in one          1 group/clk
                 read-modify-write pipeline
dm_interp        FP32 barycentrics and depth per pixel                            16 pixels/clk
dm_scoreboard    Tags, holding buffer, per-location order, retire                 1 group/clk
dm_tile_buffer   Two colour and depth-stencil buffers shared out as eight tile    64 samples/clk
                 slots, fast clear with clear values per slot
dm_blend         Blend for RGBA8, RGB10A2 and RGBA16F                             64 samples/clk,
                                                                                  16 for RGBA16F
dm_resolve       Tile load and store, MSAA resolve (clients 3 and 4)              32 B/clk each way
dm_mem_switch    VOQs, weighted iSLIP, AXI ID routing                             1 AR + 1 AW per port
dm_regs          APB register file, interrupts, counters                          n/a
================ ================================================================ =====================

Shared pieces live in ``rtl/common``: the package ``dm_tbr_pkg``, FIFOs and skid buffers, RAM
wrappers over the ASAP7 macros, the reset synchronizer, the FP32 units and the assertion macros.

Pipeline rules
--------------

At 3.125 ns a stage holds one 32-bit add with its muxing, or one 16x16 multiply. Wider
multiplies and FP32 operations are split over stages. Every unit boundary is a valid/ready pair
with registered outputs or a skid buffer, so no ready path crosses more than one boundary. No
logic searches a RAM and no divide operator is applied to signals. Arrays over 4096 bits go
through the RAM wrappers.

Streams between units
---------------------

The front end is one ordered token stream. The command processor sends primitive assembly a
token per pass start, state change, draw and pass end. The payloads that only the list writer
needs (the pass state and the back-end draw state) go to it through two side ports in the same
order, and it pops one whenever the matching token reaches it. Setup and the binner pass the
non-triangle tokens through unchanged, so pass N+1 can follow pass N through the front end
without a drain.

A stop request holds the parser before the next packet header, inside a pass or not. The list
writer reports itself busy only while it holds work that needs no further input, as listed for
``STATUS.BUSY_LIST`` in the register section. An open pass waiting for more primitives, with
combining lines open on chip, is not busy, so the block reads idle after a stop inside a pass
and resumes that pass when the stop is cleared. A command error inside a valid pass makes the
command processor send the pass end token before it halts, so the pass is ended at the failing
packet and its draws so far are rendered as its last job. A packet of an invalid pass changes no
draw state, counter or memory. Its draws still take their vertices, its ``PASS_END`` closes it,
``CMD_RPTR`` moves past it and a command error in it is recorded.

The binner hands the list writer one beat per clock with up to four bins of one triangle. The
first beat carries the parameter record. A triangle that lists no bin still sends one empty beat.

The back end receives jobs from the list writer's two-entry queue. The tile scheduler reads the
header array, which the writer dumped in the pass's bin order, and gives every non-empty tile a tile
slot. It sends the fetcher one descriptor per non-empty tile and the resolve unit one command per
tile that needs a load or a store. The fetcher turns each tile into a stream of a tile start, the
tile's primitives with their decoded draw state, and a tile end.

The fetcher reads a primitive's record once its list reader hands on the entry, and hands
primitives to the rasterizer in list order once their records are in. Small triangles take about
one entry per clock, about as fast as the reader gives them, so a record is read only about one
read latency before it is needed and the fetcher builds little lead. Inside a tile a slow record
read costs a clock or two, but at a tile change nothing downstream covers it, and a record whose
read takes 215 clocks against a mean of 178 opened a gap of 22 clocks. So the reader reads the
next tile's first list line ahead. When it is about to start one of a tile's last four list lines,
and those lines and the next tile's first line are all in the chunk buffer, it hands on the next
tile's start and first line first, provided that the record slots have room for that line and
for the rest of the current tile at once. The record stage places these early items behind a hole
of exactly the slots that the rest of the current tile takes, and the current tile's lines fill
the hole afterwards, so the record slots, the state stage and the primitive stream keep list
order and the next tile's first records are read up to four lines earlier. Reserving the whole
room at once cannot deadlock, because every slot ahead of the reservation belongs to an earlier
item and drains without any later one. The reader does not read ahead across a job's end, into or
out of a line with an error, into a tile of one list line, or when the record slots are too full
for the reservation, which happens only when the lead is long anyway.

A record slot holds one item: a tile start, a tile end, a marker or one record line of a primitive,
so a homogeneous record takes two. The hole is the current tile's remaining entries (the
next-chunk dword is not an entry), with two slots for each homogeneous record, plus one for the
tile's end, so the next tile's start follows the current tile's end in slot order. The reader goes
ahead at most once per tile, and only once the tile's start has been handed on, so the current
tile needs two lines or more. Every item that the reader hands on takes its slots even when its
record pointer lies outside the ring or its read fails, and a tile is ended only at the output,
which still drains its slots, so the hole always fills. Each tile's dropped primitives,
``read_error`` and pointer error report depend on that tile's own items alone. A pointer error is
reported when a stage finds it, so reports of two tiles need not come in stream order, which the
interface specification allows. A job's last tile always reaches the fetcher, as a descriptor of
no entries when the tile is empty, so the reader sees a job's end as a change of job between two
tiles and never reads ahead across it. Lines with a chunk read error, lines outside the ring, lines
after a bad next-chunk pointer, and the lines after an earlier error of the current tile keep the
reader in order. Record and state errors are found after the reader and do not stop it.

The rasterizer starts a tile once the resolve unit has handed the tile its slot, or one tile ahead
of that hand-over (see Tiles that start ahead of their slot). The tile may start while the previous tile of its slot is still being stored, and then each of its groups
must not touch its block until the block has been read out, cleared and, if the tile loads, loaded.
No group waits for its block at the rasterizer. Every group goes on to the shader and waits in the
scoreboard before it retires, and a group that tests depth or stencil in a block that is not ready
yet is tested late, at retire, instead of early (see Groups that wait behind the shader). At each
tile end the rasterizer emits a marker group with no quads. The marker goes to the scoreboard only,
which then knows that the tile's last group has been issued.

Groups take a tag and holding slots from the scoreboard before they enter the depth pipeline, and
only when the pipeline's output has room, so the pipeline never stalls on its early output. A group
that loses all its coverage gives both back. Groups retire from the scoreboard in per-location
order, one beat per render target, go through the late test where needed and then to blend. A group
issued while its block is not ready for it is held until the block is, and a group that tests
depth or stencil and passed the gate before its block was ready for it is tested late. A block is
ready for a group when its ready report is high and the slot's last loaded tile is the group's own
(see Tiles that start ahead of their slot).
Blend reports each group's commit back to the scoreboard, which lowers the group's block count only
then. The resolve unit stores a block once the tile's last group has been issued and no group of the
tile is left in the block. The slot goes to its next tile at the tile's marker, once the slot's
previous tile has been read out (see Hand-over at the marker), and the next tile is cleared block by
block as the store reads the old blocks out.

Tile slots
----------

The two tile buffers are shared out as eight tile slots, so that more than two small tiles can be in
flight. A buffer used to go to its next tile only once its tile had drained, about 180 clocks after
the tile's marker at a shader latency of 40, so two buffers kept the rasterizer busy only on tiles
that render about as long as that drain. 16x16 tiles that load RGBA8 under three layers of opaque
geometry render in 57 clocks, and in ``top_load_gap_small`` they left the rasterizer idle for up to
173 clocks between tiles, 82 on average. Slots are meant to close that gap. They are also the first
step towards the second figure we miss, the raster rate of tiles that load and store colour and
depth (12.11 pixels per clock in ``top_load_gap`` against 14.4). A 32x32 tile still fills its
buffer, so slots alone do not raise that rate, and the transfer at bank width below is what
shortens its read-out.

Every tile size keeps the word layout given in the interface specification (Depth, stencil and
blend, Tile buffer organisation), one word per quad and layer in each bank at any sample count.
The quad index is ``q = {block, qy[1], qx[1]}`` and the colour word address is
``{layer[1:0], q[5] | layer[2], q[4] | layer[3], q[3:0]}``, so block bits 3 and 2 are address
bits 5 and 4. A 32x32 tile uses all 16 blocks of a buffer, a 32x16 tile blocks 0 to 7 and a 16x16
tile blocks 0 to 3. A deep layout, one with more than four layers, takes block bit 3 for layer
bit 2. Only 4x passes are deep, and never in 32x32 tiles, because 64 bytes per pixel allow four
layers. The slot number takes the block bits that are left. Bit 0 of slot ``s`` names its buffer,
and ``s[2:1]``, its index inside the buffer, takes the place of the free block bits.

============ ====== ================= ================== ==================================
Tile size    Deep   Slots per buffer  Slots handed out   Block of the buffer for tile block k
============ ====== ================= ================== ==================================
32x32        no     1                 0 and 1            k
32x16        no     2                 0 to 3             {s[1], k[2:0]}
32x16        yes    1                 0 and 1            k
16x16        no     4                 0 to 7             {s[2:1], k[1:0]}
16x16        yes    2                 0 to 3             {0, s[1], k[1:0]}
============ ====== ================= ================== ==================================

For example slot 5 of a shallow 16x16 pass lives in buffer 1 at index 2. Its tile's blocks are
blocks 8 to 11 of the buffer, its quads have indices 32 to 47, and layer l takes colour words
64l + 32 to 64l + 47 and depth words 32 to 47. In a deep 16x16 pass slot 3 is index 1 of buffer
1, so it holds blocks 4 to 7 and quads 16 to 31. Layers 0 to 3 take colour words 64l + 16 to
64l + 31 and layers 4 to 7 take 64(l - 4) + 48 to 64(l - 4) + 63. A shallow 32x16 slot 2 holds
blocks 8 to 15 of buffer 0 (quads 32 to 63), and a deep 32x16 slot 1 holds blocks 0 to 7 of
buffer 1, with layers 4 to 7 in words 32 to 63 of each 64. A 32x32 slot is its whole buffer.
Counting slots in bytes instead would overlap tiles, because a 1x pass fills one sample lane of
each word, and one 32x32 tile with depth already covers every depth word.

Non-empty tiles take slots in order, from 0 to the layout's last slot and round again, so
consecutive tiles still alternate between the buffers and a buffer's bank ports serve only its own
slots. Passes of the same layout carry the order on without a wait. When the layout changes
(tile size, or deep against not deep), the next tile takes the first slot of the other buffer, slot
0 or 1, which keeps the alternation across the change. After reset the first non-empty tile
takes slot 0. An empty tile takes no slot.

The rasterizer puts the slot and the block of the buffer (``slot_block``) in every group, the
latter in ``block_in_tile``, and the marker carries the slot as well. Every address that is
computed from the block then lands in the slot's own words, and state kept per block stays
indexed by buffer and block: the scoreboard's in-flight counts, the depth unit's pending-late
counts and hierarchical-Z ranges, and the resolve unit's ready flags, load-line counts and
read-out marks. A buffer has 16 blocks in every layout and the slots of a layout share them out,
so none of this state grows. What belongs to a tile rather than a block moves from the buffer
to the slot. That is the scoreboard's marker count and, in the resolve unit, the waiting and
free flags, the generation and owner generation and the clear and mark bookkeeping. A slot is
cleared block by block as the old rule cleared a buffer, and it is freed at its tile's marker as
described below.

Clear values are kept per slot, two sets each, so that the next tile of a slot can be cleared
while the store still reads the words its previous tile left at their clear value. Two sets per
buffer would not be enough. With four slots a buffer can hold tiles of two passes with different
clear values, and a tile handed out before an older tile of the previous pass had been read out
would take over the set that the older tile still reads. The sets are 8,704 bits of flops, above
the 4,096 bits from which arrays go through the RAM wrappers, because every bank's read and
write merge picks a value from them in the same clock.

A change of layout changes the words a slot covers, so a new slot can overlap several old ones.
Going from four slots a buffer to one, new slot 0 covers the words of old slots 0, 2, 4 and 6. A
tile whose layout differs from that of the previous tile handed a slot of its buffer therefore
waits until every block of the buffer has been read out and every older slot of the buffer is
free, and it is then cleared whole. Passes that keep their layout never pay this wait.

The resolve unit's command queues, store queue and order table must hold a command for every tile in
flight and for the loads that walk ahead of them, so that the slots and not the queues limit the
tiles in flight. With the eight commands and the one-tile store queue that two buffers needed, at
most three tiles would hold slots, and the 16x16 loading scene would get a tile every 93 clocks at
best.

Hand-over at the marker
~~~~~~~~~~~~~~~~~~~~~~~

A slot goes to its next tile as soon as its tile's marker has been issued, and not once every block
of the tile has drained. The new tile's groups wait until their own block has drained, been read
out, cleared and, if the tile loads, loaded, which is the per-block wait that the slots already had
(see Groups that wait behind the shader for where they wait). Blocks drain in raster order, so block
k of a two-layer 32x32 tile drains about 68 + 4k + 180 clocks into the tile and is read out about 10
clocks later, while the next tile of its slot reaches it at about 256 + 4k. That tile waits a few
clocks at most, where it used to wait for the whole drain, and two slots keep the rasterizer busy.

Three rules keep this safe:

* The slot is freed only once the tile before the current one has been read out in every block,
  the current tile's clear has marked every block and its load has landed. A slot then holds at
  most two tiles that touch its words, the one being read out and the one rendering, so two
  clear-value sets and one load generation bit per slot remain enough.
* The scoreboard counts the issued markers of each slot, the resolve unit takes one off the count
  at the hand-over and remembers the marker itself until the store takes the tile. The next
  tile's marker may be issued before the hand-over, when that tile started ahead of its slot, or a
  few clocks after it, when the tile has no groups. A flag would lose that marker, and the slot
  would never drain.
* The freed tile's blocks are held from the hand-over, not from the store's take, so the next
  tile's clear marks each block only after the store has read it out, however far behind the
  store is.

For example, tile A's marker hands the slot to B while A still drains. B is empty and its marker
is issued at once, but the slot waits for A's read-out before it goes to C. Handing it over
earlier would let C's clear take the set that A's words still read as, and C's load would walk
A's generation.

Hierarchical Z resets a block's range when the block is cleared for its next tile, at the slot's
clear for the blocks cleared at once and at the mark for each later block, rather than at the
buffer's next group. The old tile may still write its late blocks after the new tile's first group
has been tested, but it never writes a block after that block's clear.

In the 16x16 loading scene a tile holds back the groups of the tile two after it in its slot, and
the start of the tile three after it, until it has been read out about 57 + 180 + 43 = 280 clocks
after it started (raster, drain and the read-out of its first pair). Eight slots then allow two tiles per slot every 280 clocks, one every 18 clocks,
and the tile's own 57 clocks of raster set the rate.

Groups that wait behind the shader
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Where a layout has one slot per buffer (32x32 tiles, and deep 32x16 tiles), the first groups of tile
N + 2 need the blocks of tile N. At shader latency 40 a tile of small triangles drains about 100 to
140 clocks after its marker, because its last groups are still with the shader and blend, and a
one-layer tile is then read out a block pair about every 11 clocks. Tile N + 1 of small triangles
rasterizes in 130 to 200 clocks, which does not cover the drain and the read-out. A group that
waited for its block at the rasterizer would stop every group behind it and leave the group port
idle. So no group waits there. A group that does not test depth or stencil touches its block first
in blend, after the shader, so it waits there instead. A group that tests depth or stencil would
read the block's depth words in its early test. When its block is not ready it is tested late, which
moves its first touch of the block to the late test after retire, and it waits before retire like
any other group. Its trip through the depth pipeline, the interpolator and the shader covers most of
the wait, and the rasterizer does not stop for it. The rule is the same in every layout.

The rasterizer's gate lets every group pass. It sets the group's ``late`` bit when the draw state
tests depth or stencil and its block is not ready for it, by the resolve unit's current ready report
and the slot's generation, and
the depth unit sends a group with that bit set down its late path, as it does for a draw that may
discard. Such a group skips the early test and the hierarchical Z check, goes to the shader with
its coverage in the depth range, and raises the pending-late count of each of its quad locations.
The depth unit reads and writes depth words, and checks and updates hierarchical Z, only in the
early and late tests of groups whose draw tests depth or stencil. A group of a draw that tests
neither never touches depth words or hierarchical Z, early or late. The pending-late counts are
kept per location and are never reset by a clear. So a group that passes the gate before its block
is ready leaves no trace in the old tile's depth state. Every
later group at one of its locations goes late behind it, by the rule for pending late groups, so
the depth and stencil writes at each sample stay in submission order. The group takes its tag and
holding slots and is shaded as usual. The scoreboard registers the resolve unit's
ready report per block and the slot generations, and marks a group held when it is issued into a
block that the registered ones do not find ready for it. A held group takes no part in the retire
pick, and its beats wait in the holding RAM. It becomes a candidate again in the clock the
registered ones find its block ready for it, like a group
whose last beat has just come back. Groups behind it at one of its locations wait for it in
per-location order as before.

The report of a block rises once while a tile owns its slot and stays high until the slot is handed
on, and the slot is handed on only at a clock in which every block of the tile is reported ready
(the first of the three rules above). The scoreboard reports the owner's marker to the resolve unit
only once its registered generation of the slot is the owner's, so a tile that started ahead and
had its marker issued before its own load pulse is not handed on before that. The registered report
and generation are therefore the owner's in the clock after the hand-over at the latest, so every
held group is released by then, before the slot's next tile
is cleared, and never waits for that tile. A group that the registered report and generation
find ready is never issued in the first clock in which the current ones no longer do
(``a_issue_after_fall`` in the scoreboard). Every group of the old tile was issued before its
marker, and a group of the next tile fails the generation check until that tile's ``tile_loaded``
pulse, which comes after the hand-over.

The block's in-flight count takes every group at issue, so it may hold the groups of the tile that
owns the slot, some of them held, and the held groups of a tile that started ahead. A held count
per block and generation holds the number of held groups of each. The held groups of one
generation in a block are released in the same clock, so their count is cleared when the
registered report is high for that generation. The resolve unit's drain check sees the in-flight
count less every held count whose generation the block is not currently ready for. The store of
the old tile then never waits for the new tile's groups, which wait for that store, and the new
tile's store waits for every group of its own, held ones included. The check takes the current
report and generation rather than the registered ones, so that it counts the held groups from the
clock the block is ready, and the held count is already zero in the clock after a hand-over, when
the current report is low again and the old tile's released groups must still be counted. Commits
of two tiles never interleave in a block. The old tile's groups in it have all committed before it
is read out, and the new tile's held groups retire only after that, so one in-flight count serves
every tile.

No wait forms a cycle. A held group waits for the store of the old tile, which waits only for the
old tile's groups. Those were issued before the held group and hold their tags and holding slots,
and no retire of them depends on a later group. Held groups may take every free tag, which stops
the rasterizer until the old tile's read-out releases them, but they cannot stop that read-out.

A late group reaches the late test only after its retire, which waits for the block's registered
report, and by then the old tile's groups have committed, the block has been read out, and it has
been cleared (which also resets its hierarchical Z range) and loaded. The late test therefore reads
the new tile's depth words, whether the depth of the old tile was stored or discarded, and whether
the new tile clears or loads. Its late test writes the block's hierarchical Z range like an early
test, so the range of a block cleared for the new tile covers what its late groups wrote, and the
range is not used until every quad word of the block has been written since the clear. A late
group costs the depth pipeline a second pass, its late test, which takes the pipeline ahead of a
rasterized group for that clock (a retired beat that needs no test enters beside a rasterized
group), and it reaches the shader even when its early test would have removed it. Both costs fall
on groups that meet a block that is not ready and on every later group at their locations that
arrives before they have been tested. That can chain: each late group keeps its locations pending
for about a shader latency, so in a tile with several depth-tested layers, or one that loads, most
groups may go late until the chain breaks at a location with no pending group. A tile that loads
only colour sends its depth-tested groups late as well, because the ready report covers the whole
block. The rate tests with depth-tested draws measure that cost. Whether a group meets
such a block depends on timing, so the coverage that a depth-tested group shows at the group port,
and ``CNT_GROUPS``, may be those of an early or of a late test, as they already could be behind a
group of a draw that may discard.

The store still reads first the pair that the rasterizer's current group needs. The gate reports
the group's buffer and pair to the resolve unit in every clock in which a group passes into a block
that is not ready (``gate_wait_i``). The resolve unit registers the report, and the store takes it
into account only when it picks its next pair in the clock after, so it is a hint that steers the
pick toward the pair that the next tile's groups enter while they stream past.

Tiles that start ahead of their slot
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The hand-over closes a loop through the back end. Tile N's marker leaves the rasterizer and is
issued in the scoreboard about 20 clocks later, behind the gate and the depth pipeline. The resolve
unit then hands the slot on and prepares tile N + 2, and the rasterizer could start that tile only
after its ``tile_loaded`` pulse, 26 clocks after the marker in all. In a layout with one slot per
buffer, tile N + 1 alone had to fill those clocks. A tile of a few small triangles fills 3 to 9 of
them, so the group port sat idle for up to 23 clocks after it. Layouts with more slots lost clocks
in the same way whenever the tiles between two tiles of one slot were that short.

So a tile may start one tile ahead of its slot. The rasterizer starts a tile after the tile's own
``tile_loaded`` pulse, as before, or when the previous tile of its slot started in the same layout
run and has had its pulse. Its groups then pass the gate and the depth pipeline while the slot still
belongs to the previous tile, and the scoreboard holds them until the slot has been handed to their
tile and their block is ready for it. A slot then has at most three tiles in flight: the one being
read out, the one that owns it, and one that started ahead and touches no tile-buffer word yet.

The block report alone cannot tell these tiles apart, because before the hand-over it belongs to
the tile that owns the slot. We give every tile a generation, the number of earlier tiles of its
slot modulo two. The gate and the scoreboard each count the markers of each slot that have passed
them, so a group's generation follows from the order of the stream and is not carried in the
group. The top level keeps the generation of the tile last reported loaded in each slot, toggled by
each ``tile_loaded`` pulse. A block is ready for a group only when its report is high and the
group's generation equals that of the last tile loaded in the group's slot. A group of a tile that
started ahead fails the check until its tile has been handed the slot and its block has been read
out, cleared and loaded, and a group of the owning tile sees the block report as before. A tile
starts ahead only behind the previous tile of its slot in the same layout, so the two cover the
same blocks and one bit tells them apart. The first tile of each slot after reset and after a
change of layout waits for its own pulse, so that a block of the old layout is never taken as
ready for a tile of the new one. A depth-tested group of a tile that started ahead goes late, like
any group that meets a block that is not ready.

A few details decide correctness:

* A tile starts when its first block, or its marker when it has no groups, leaves the head of the
  rasterizer's block queue. A layout run is the sequence of tile starts of one slot layout (tile
  size and deep flag), across passes, jobs and partial renders, and any other layout or a reset
  ends it.
* After reset every slot's loaded generation is one, that of a tile before the first, so no group
  of a slot's first tile is ready before that tile's pulse.
* The scoreboard keeps two things per slot: a generation bit that flips with each issued marker of
  the slot and is never lowered, and the count of issued markers that the resolve unit lowers at
  each hand-over. The gate keeps only the generation bit.
* The slot's loaded generation flips two clocks after the ``tile_loaded`` pulse. The first group of
  a tile that waited for its pulse leaves the rasterizer two clocks after the pulse, so a group of
  a tile that started ahead passes the gate no earlier after the pulse than before, and the
  generation flips long after the old tile's reports fell at the hand-over.
* An empty tile never reaches the rasterizer. The empty last tile of a job reaches the fetcher as a
  descriptor without entries, which the fetcher turns into an item of its own and does not pass on.
* A group that started ahead raises pending-late counts, which are kept per location and shared by
  every tile of the block. That only makes later groups at the location late.

The held groups of the owning tile in a block are released when the block becomes ready, and
those of the tile that started ahead stay held, which is why the scoreboard keeps a held count per
generation. Its marker may be issued before the hand-over of its slot, which is why the scoreboard
counts markers. The marker count never exceeds two, because a third tile of the slot cannot start
before the second has had its pulse, and that pulse follows the hand-over that takes the first
marker off the count.

No wait forms a cycle. A group that started ahead waits for its slot's hand-over, and that waits
for the owning tile's marker, which was issued before the group, for the owning tile's clear and
load, and for the read-out of the tile before, whose groups are older still. Groups that started
ahead may take every free tag, which stops the rasterizer, but nothing they wait for needs a tag.

Tile transfer at bank width
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A tile that loads and stores colour and depth moves 8 KB each way. At one bank port cycle per 32
bytes the store's read-out and the load's scatter took the same port cycles that the depth tests
and blends of the tile rendering in that buffer need, and every second tile's read-out stretched to
about 400 clocks. The store and the load therefore move whole bank rows where they can. A word
holds a 2x2 quad, and the four parity banks at one address hold a 4x4-pixel square, so one port
cycle of each bank covers four rows of a line's 16 pixels.

The store reads a line into an assembly slot, a quad pair per step. A line that starts on the first
row of a bank row (y a multiple of four) also reads the other two banks at the same addresses, which
hold the two rows below its quad pair, and so fills the slots of the three lines below it in the
same port cycle. There are eight assembly slots of 64 bytes in flops (4,096 bits). Finished lines
wait in a staging RAM of 40 lines (2,560 bytes) until memory takes them, so the read-out runs ahead
of the writes and a block pair is read out, and free for the next tile of its slot, as soon as its
lines are in the staging. The staging is sized from the rates of the four-layer colour-and-depth
scene: the read-out runs at about 64 B/clk and memory takes 44.8 B/clk at 70% ready, so about
8192 x (1 - 44.8 / 64) = 2,458 bytes of a tile must wait. That covers the 2.1 KB that a 225-clock
drain needs. The store then writes up to 47 B/clk when both ports have room (``resolve_rate``).

The load scatters with two engines per kind, one for the rows that land in banks 0 and 1 and one
for banks 2 and 3, so the four engines together write a whole bank row per clock where the lines
of a bank row are there. Their queues keep issue order per engine, so the rule that a later tile's
line never stands in front of an earlier tile's line holds per engine.

Tile loads
----------

A tile that loads colour and depth brings 8 KB through the one response lane of client 3, which
takes 256 clocks at 32 B/clk, while the tile renders in about 261. The load must therefore run
continuously and reach its tile buffer while the tile before it renders. We do not wait for the
slot. The scheduler sends every command as soon as it is found, and the resolve unit takes it
into a load stage that walks the tile's lines and issues their reads while the previous tile of
the same slot is still being rendered. The command then waits in the hand-off queue until the
prepare stage hands it the slot, once the slot has been freed.

The load stage starts a tile's walk once the walk before it has ended, the previous tile of its slot
has been handed the slot and no store of an earlier job that the tile must follow is waiting for a
write response (see the order table below). The second condition keeps at most two tiles per slot
with lines in the unit, the one that owns the slot and the next one. Every line carries a generation
bit of its slot, which is flipped for each tile handed the slot, so a line is scattered only once
its own tile owns the slot. Each buffer keeps a count of outstanding lines per block and generation,
and a block is loaded when its row has been walked and its count is zero. The slots of a layout
never share a block, so the slot's generation bit is enough to tell the two tiles of a block apart.
A line of 16 pixels at 4 bytes counts in both blocks of its pair.

Issue is held only by the line RAM. A read takes a line slot (a pair of load tags) in the clock
it is issued, and the slot is freed when the line has been scattered. Each scatter engine takes
its lines in issue order from a queue that is written when a tag pair is closed, not when its
data arrives. A line of a later tile can then never stand in front of a line of an earlier tile
that the later one waits for, so lines that wait for their block never block the tile that
would free it.

Three hazards need care. A load must not write a block that the previous tile of its
slot still renders or that the store has not read out, which the generation bit and the
prepared check rule out. A block must not be reported ready while a line for it is in flight,
which the per-block counts rule out, since the count is raised when the line is walked. The
tiles of a resumed partial render must read what the job before stored, which the order table
covers.

A store shares its buffer's bank RAMs with the next tile of its slot and with the tiles in the
buffer's other slots. While these render over the store's tail, their depth tests and blends win the
ports, so the store reader and the load scatter get only the clocks they leave. At 32 B per port
cycle, every second tile's read-out in the four-layer scene of ``top_load_gap`` took 380 to 425
clocks. With the transfer at bank width it takes 244.6 clocks on average, measured at the
ports, and the scene runs at 13.46 pixels per clock against 14.4.

Loads and stores of different jobs are ordered by tile within a pass. A job that continues a
pass (``first_of_pass`` clear) has the surfaces and the tile grid of the job before it, and
tiles share no line, so a load or store of tile T only has to wait while a store of T by an
earlier job still has a write without its response. The first job of a new pass keeps the job
rule and waits until every store of the earlier jobs has been acknowledged. After a partial
render the resumed job starts again at the first tile of the pass, while the writes still in
flight belong to the last tiles, so its first load goes out at once rather than about 500
clocks later.

The resolve unit keeps these stores in an order table of 24 flop entries, one per command from the
clock the command is taken until every write of its store has been acknowledged. An entry holds the
tile coordinates, a two-bit job number and, once the store has pushed the tile's last line into the
reader's write queue, the number of writes pushed by then. The queue issues writes in push order
with consecutive tags, so we keep one bit per tag for its response and a pointer that steps over the
acknowledged tags in issue order. The oldest entry retires once the pointer has reached its count,
and the entry of a job's last command raises ``job_stored_o`` as it retires. The counts and the
pointer are 10 bits wide, two more than a tag, and are compared by the sign of their difference. A
4x tile stores up to 1536 lines (four RGBA8 targets stored both ways and depth), more than the 256
store tags, so the reader lets a write take its tag only while the tag is at most 254 past the
pointer. The reader judges that room a clock ahead from the pointer's register, so a tag is issued
again only after its previous write has been answered, whatever the latency of the responses around
it. An assertion checks it. A load is checked against the table when its walk would start, and a
store, an empty tile's clear lines and its streamed resolve when the store stage takes the command.
The command waits while an entry of the job before its own has the same tile, or, in the first job
of a pass, while that job has any entry left. Only the previous job needs comparing, because a job
is taken only after the job two before it has been stored.

The table is sized for the commands the unit holds with eight tiles in flight and for the tiles
whose writes are in flight. The unit holds up to 24 commands, six in the input and hand-off queues
and 18 in the store queue, which keeps two tiles for each slot (the freed one being read out and
the one that took the slot) and two empty tiles. A write is answered about 200 clocks
after it is issued, and the smallest common store, a 16x16 RGBA8 tile at 1x, takes 32 clocks at 32
B/clk, so about seven tiles have writes in flight. The table therefore fills before the queues
when many small tiles are in flight. When the table is full the unit takes no further
command until the oldest entry retires, so no entry is lost and only later walks wait.

A tile's lines are known to be in the write queue when the reader has completed as many stored
lines as were walked up to the tile's last pair, the count that also releases the pair's blocks.
The reader completes the stored lines of a partial render in the order they were walked, so the
count finishes every tile of a partial render exactly, and only those tiles are compared with a
continuing job. In a last render an RGBA16F resolve line completes after the lines behind it, so
a tile's entry may finish a few lines early. No later job of the pass reads that tile, and the
entry of the job's last command is still exact, because the next job starts a new pass and lets
no stored line into the reader until every entry of the job has retired. Clear lines enter the
queue in the clock they are taken, and an empty tile, with its streamed resolve writes, is done
only once the reader is idle.

Memory clients
--------------

Every client request is one 64-byte line. A client gives each request a tag of its own and
reserves room for the response before it asks, so responses are never back-pressured. The
switch sends a line to the port given by a hash of its address and routes each response back by
the client bits of its AXI ID.

================ ====== ============= ==================================================
Client           Number Direction     Traffic
================ ====== ============= ==================================================
dm_cmd           0      Read          Command ring
dm_list_writer   1      Write         Records, list chunks, bin headers
dm_tile_fetch    2      Read          Bin headers, list chunks, records, state records
dm_resolve       3      Read          Tile loads
dm_resolve       4      Write         Tile stores
================ ====== ============= ==================================================

Memories
--------

============================== ================================= =========================
Memory                         Size                              Kind
============================== ================================= =========================
Colour tile buffers            2 x 64 KB                         1R1W banks
Depth-stencil tile buffers     2 x 16 KB                         1R1W banks
Bin tail table                 8192 entries in 4 banks           1R1W
Scoreboard holding buffer      128 beats of 128 bytes            1R1W
Fetch reorder and records      about 20 KB                       1R1W
Write-combining lines          128 x 64 bytes                    1R1W
Resolve load lines             192 x 64 bytes                    1R1W
Resolve store staging          40 x 64 bytes                     1R1W
Touched bits                   32768 bits, one per tile          1R1W
Small FIFOs and skid buffers   under 4096 bits each              flops
============================== ================================= =========================

The load line RAM is sized for a continuous load. The test memory answers at most 190 clocks
after a request, and the switch and the unit's own request and response registers add about 10,
so a load at 32 B/clk has about 200 x 32 = 6400 bytes, or 100 lines, in flight. On top of those,
the lines of one block row of colour and depth of a 32x32 RGBA8 tile (32 lines) must already
wait in the RAM when the store reads the previous tile's row out, so that the load keeps up with
the read-out. That gives 132 lines. Each of the two RAMs (one per line of a tag pair) is built by
the RAM wrapper from 64-row macros, and we take 96 pairs, 192 lines, which leaves load tags 0 to
191 and streamed-resolve tags 192 to 207 inside client 3's eight tag bits.

Each bank of the bin tail table is built from eight groups of eight 64x64 macros. Every group keeps
its own registered copies of the read address, the write address and the port selects, which the hit
pipeline and the header dump present a clock ahead of the access, so no address or select gate
drives the pins of more than one group. Each group also keeps its own registered copy of the write
enable, address and data, so the allocation stage's write reaches the macros a clock after the
stage, and no gate of the chunk allocation drives the data pins of a whole bank. A read of the same
bin in that clock still returns the old word, so the hit pipeline registers the match against the
word being read and forwards the written word after the two newer forwards. A sweep or dump clear
zeroes a group's data after its register, through one clear flag per group. The dump never reads
while a write is pending. The dump steps its table address along the bin order by adds alone, and
its reads land one clock after the walk chose the bin.

Each combining bank keeps the slot and the lane of its operation as one-hot registers, which the
hit pipeline presents a clock ahead (the flush slot during a flush). The slot's read mux and write
enables and the lane's mask bit then start at a register, not at a decode of the binary slot that
fanned out to all 32 slots. The binary slot still addresses the line RAM. The record writer selects
its line data and address by its step register and state flag alone, which agree with the full step
decode whenever a line is valid, so the decode that pops the record queues stays off the buffer
tree of the 512-bit line select.