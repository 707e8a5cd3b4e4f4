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
dm_list_writer   Records, chunked lists, tail table, write combining, header     4 hits/clk
                 dump, partial renders, job queue (client 1)
dm_tile_sched    Tile order, buffer allocation, touched bits, load and store      1 tile/clk
                 decisions
dm_tile_fetch    Lists, records and state records eight tiles ahead, reorder by   1 primitive / 2 clk
                 tag (client 2)
dm_raster        Per-tile edge setup, 8x8 block then quad traversal, groups       1 group/clk
dm_depth         Hierarchical Z, early and late depth and stencil in one          1 group/clk
                 read-modify-write pipeline
dm_interp        FP32 barycentrics and depth per pixel                            16 pixels/clk
dm_scoreboard    Tags, holding buffer, per-location order, retire                 1 group/clk
dm_tile_buffer   Two colour and depth-stencil buffers, fast clear                 64 samples/clk
dm_blend         Blend for RGBA8, RGB10A2 and RGBA16F                             64 samples/clk,
                                                                                  16 for RGBA16F
dm_resolve       Tile load and store, MSAA resolve (clients 3 and 4)             32 B/clk each way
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

The binner hands the list writer one beat per clock with up to four bins of one triangle. The
first beat carries the parameter record. A triangle that lists no bin still sends one empty beat.

The back end receives jobs from the list writer's two-entry queue. The tile scheduler reads the
header array, which the writer dumped in the pass's bin order, and sends the fetcher one
descriptor per non-empty tile and the resolve unit one command per tile that needs a load or a
store. The fetcher turns each tile into a stream of a tile start, the tile's primitives with
their decoded draw state, and a tile end.

The rasterizer waits at a tile start until the resolve unit reports that the tile's buffer holds
its initial contents. A tile that loads nothing may start while the previous tile of its buffer
is still being stored, and then each of its groups waits in front of the depth unit until the
store has read its block out and the block has been cleared. At each tile end it emits a marker group with no quads. The marker goes to
the scoreboard only, which then knows that the tile's last group has been issued.

Groups take a tag and holding slots from the scoreboard before they enter the depth pipeline,
and only when the pipeline's output has room, so the pipeline never stalls on its early output.
A group that loses all its coverage gives both back. Groups retire from the scoreboard in
per-location order, one beat per render target, go through the late test where needed and then
to blend. Blend reports each group's commit back to the scoreboard, which lowers the group's
block count only then. The resolve unit stores a block once the tile's last group has been
issued and the block's count is zero. Once every block of the tile has drained and the buffer's
previous tile has been read out, the resolve unit frees the buffer for the scheduler's next
tile, which is cleared block by block as the store reads the old blocks out.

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
Fetch reorder and record buffer about 20 KB                      1R1W
Write-combining lines          128 x 64 bytes                    1R1W
Resolve load lines             128 x 64 bytes                    1R1W
Touched bits                   32768 bits, one per tile          1R1W
Small FIFOs and skid buffers   under 4096 bits each              flops
============================== ================================= =========================
