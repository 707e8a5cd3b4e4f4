Tile scheduling and list fetch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tile scheduler takes the jobs that the list writer queues, reads each job's header array
and walks the pass's tiles. It sends the resolve unit one command per tile that needs work and
the fetcher one descriptor per tile that has primitives. The fetcher follows each tile's list
chain, reads the records and the state records they name, and hands the rasterizer a tile start,
the tile's primitives in list order and a tile end. Jobs are rendered in queue order, and a
job's tiles in the order given below.

Tile order
~~~~~~~~~~

The scheduler reads the header array from ring offset 0, eight 8-byte ``bin_header_t`` per line,
and takes bins in header order, which is the pass's bin order defined with the list format. The
pass has Bx = ceil(width/32) by By = ceil(height/32) bins. For reference, bin number n of the
header array is at:

* row-major: bx = n mod Bx, by = n div Bx;
* serpentine: rows as in row-major, with bx counted from the right (Bx - 1 - n mod Bx) in odd
  rows;
* Morton: 4x4-bin super-tiles walked row-major (ceil(Bx/4) per row). Inside a super-tile the
  bin with local index k (0 to 15) sits at x = 2*k[2] + k[0], y = 2*k[3] + k[1], and bins
  outside the Bx by By grid are skipped, so the header array holds exactly Bx*By entries.

Each bin is then split into tiles, which follow one another before the next bin starts. Tile
coordinates ``tx`` and ``ty`` count tiles of the pass's size from the render-area origin.

========== ============================ ====================================================
Tile size  Tiles per bin                Order inside the bin (tx, ty)
========== ============================ ====================================================
32x32      1                            (bx, by)
32x16      2                            (bx, 2by), (bx, 2by+1)
16x16      4                            (2bx, 2by), (2bx+1, 2by), (2bx, 2by+1), (2bx+1, 2by+1)
========== ============================ ====================================================

A tile whose origin lies at or beyond the render area's width or height is skipped. It gets no
command, no descriptor and no touched bit use. For example a 40x40 area in 16x16 tiles has
tiles 0 to 2 in each direction, and bin (1, 1) holds only the tile (2, 2).

Every tile of a bin shares the bin's list, so a tile is non-empty when its bin's
``entry_count`` is not zero. The rasterizer clips each primitive to the tile.

Touched bits
~~~~~~~~~~~~

The scheduler keeps one touched bit per tile of the pass being rendered, 32768 in all, indexed
by 4 x (bin number in header order) + (tile number inside the bin). A touched bit says that an
earlier render of the same pass stored the tile whole to memory. The bits read as zero
throughout a pass's first job, which rewrites every bit of the pass, so nothing depends on
earlier contents. A job with ``partial`` set sets the bit of every non-empty tile it renders.
Other jobs leave the bits unchanged.

Commands and decisions
~~~~~~~~~~~~~~~~~~~~~~

Every command carries the tile's touched bit as it was before the job, in ``touched``. The last
render of a pass is the job with ``last_of_pass`` set. The resolve unit applies the same rules to
decide what each command does.

====================== ============= ======================================================
Tile                   Job           Command, and what the tile gets
====================== ============= ======================================================
Non-empty, touched     any           TCMD_RENDER. Every attachment loads from memory.
Non-empty, untouched   any           TCMD_RENDER. Each attachment applies its load operation.
Non-empty              partial       Stored whole (every enabled target, every sample,
                                     depth and stencil), touched bit set afterwards.
Non-empty              last render   The pass's store operations.
Empty, touched         last render   TCMD_EMPTY. Loaded, resolved and stored like a
                                     non-empty tile with no primitive.
Empty, untouched       last render   TCMD_EMPTY when an enabled stored attachment has load
                                     operation clear (its clear value is stored), or when the
                                     pass resolves loaded samples (4x MSAA, a target with
                                     load operation load and a resolve store). Otherwise no
                                     command.
Empty                  partial       No command.
====================== ============= ======================================================

A colour attachment is stored when its ``store_op`` is not ``STORE_NONE``, depth and stencil
when the depth store operation is ``DEPTH_STORE_STORE``. Only enabled attachments count.

A job's last tile in the order above always gets a command with ``last_of_job`` set, so that the
resolve unit can report the job stored. When that tile would get no command by the table, it gets
a TCMD_EMPTY that needs no work (the resolve unit applies the table and finds nothing to do).
No other command has ``last_of_job`` set.

The fields of ``tile_t`` in a command or descriptor are filled as follows.

=============== ==========================================================================
Field           Value
=============== ==========================================================================
entry_count     The bin header's count (zero in TCMD_EMPTY)
head_chunk      The bin header's head chunk offset
bx, by, tx, ty  Bin and tile coordinates
slot            Tile slot of a TCMD_RENDER (three bits), zero in TCMD_EMPTY
job_slot        ``job_id[0]`` of the job
load            One when the tile reads memory before rendering: touched, or an enabled
                attachment with load operation load. For TCMD_EMPTY: touched, or the pass
                resolves loaded samples.
last_of_job     As above
msaa4           From the pass
tile_size       From the pass
width, height   From the pass
targets         Number of enabled colour targets
formats         ``format`` of each target slot, whether enabled or not
=============== ==========================================================================

Tile slots
~~~~~~~~~~

The two tile buffers hold eight tile slots, and slot s lives in buffer s[0]. How many of them a
pass uses depends on its slot layout, which is its tile size and whether it is deep, that is
whether its tiles have more than four colour layers (see Tile buffer organisation in the pixel
section). Only a 4x pass can be deep.

========== ====== ================
Tile size  Deep   Slots used
========== ====== ================
32x32      no     0 and 1
32x16      no     0 to 3
32x16      yes    0 and 1
16x16      no     0 to 7
16x16      yes    0 to 3
========== ====== ================

Non-empty tiles take the slots of their layout in order, across jobs and passes, and the last
slot of the layout is followed by slot 0. When a tile's layout differs from that of the previous
non-empty tile, the tile takes the first slot of the other buffer instead, slot 1 when the
previous tile was in buffer 0 and slot 0 when it was in buffer 1. Consecutive non-empty tiles
therefore always alternate between the buffers. For example, after a shallow 16x16 pass whose last
tile took slot 4, a 32x32 pass takes slots 1, 0, 1 and so on. After reset the first non-empty tile
takes slot 0.

Commands leave in tile order as soon as the resolve unit takes them, whether or not their slot is
free, so that the resolve unit can issue a tile's load while the previous tile of its slot is still
being rendered. The resolve unit holds up to 24 commands (enough for two tiles in every slot and the
loads walked ahead of them), and it takes none while 24 commands it has taken still have stores that
are not acknowledged. It hands a slot to its next TCMD_RENDER once the slot has been freed since its
previous tile, which happens once the marker of that tile has been issued, while its groups may
still be at the shader, but never before the slot's tile before that has been read out (see Slot
hand-off in the surfaces section). A tile whose layout differs from that of the previous tile handed
a slot of its buffer also waits for the rest of the buffer. The resolve unit prepares the next tile
block by block as described for surfaces under slot hand-off and tile loads. The fetcher gets each
non-empty tile's descriptor as soon as the tile is found. Up to sixteen commands wait in order in
the scheduler, so the walk goes on meanwhile, and the fetcher follows the list chains of eight tiles
at once and holds sixteen tiles in all. ``tile_started_o`` pulses one clock after each TCMD_RENDER
is sent.

Jobs
~~~~

The scheduler holds up to two jobs in ``job_table_o``, in slot ``job_id[0]``. Jobs must come
numbered from zero after reset and one up each, as the list writer numbers them. A job is taken
when its slot is free and frees it at the ``job_stored`` pulse for that slot. ``pass_done_o``
pulses one clock after the ``job_stored`` pulse of a job that has ``last_of_pass`` set. The
``error`` flag of a job does not change how it is rendered, and the fetcher's pointer checks keep
every read inside the ring.

Header reads go out through the fetcher, which forwards them on client 2 with tags of their own
(below). Header lines are read ahead of the tile walk, up to 16 lines in flight, so that runs of
empty bins cost one clock per bin and the next non-empty tile is found while the rasterizer
works on the current one.

List fetch
~~~~~~~~~~

A tile's list starts at ``head_chunk`` and holds ``entry_count`` entries. Chunk k of the chain
(k = 0 for the head) is min(64 x 2^k, 1024) bytes long and holds bytes/4 - 1 entries in list
order, followed by a dword with the ring byte offset of the next chunk. The fetcher reads only
the lines that hold the tile's remaining entries, and the last line of a chunk when the list
continues past it. The low six bits of a chunk offset are ignored.

Each entry names a record at ring offset ``record_line`` x 64, one line for ``REC_SCREEN`` and
two consecutive lines for ``REC_HOMOGENEOUS``. The record's ``state_line`` names its state record,
whose low bits hold the ``be_state_t`` that goes with the primitive. The ``kind`` field of the
entry decides the record size; the record's own ``kind`` field is not read.

The fetcher emits on ``prim_o``, in job order and tile order:

============= =================================================================================
Kind          Fields
============= =================================================================================
BK_TILE_BEGIN ``tile`` (the descriptor)
BK_PRIM       ``tile``, ``rec_kind``, ``record`` (a screen record in bits 511:0 with the upper
              half zero, a homogeneous record in all 1024 bits), ``state``
BK_TILE_END   ``tile``, ``read_error`` set when the tile's list was ended early by an error
============= =================================================================================

Fields that the table does not name are zero. ``read_error`` is zero in BK_TILE_BEGIN and
BK_PRIM.

State records go through a sixteen-line cache, fully associative and keyed by ``state_line``. The
cache is emptied when the first tile of each job reaches the state lookup, and a fill still in
flight from an earlier job does not make its line valid. A state record is therefore never taken from a
previous job, although the list writer may rewrite a ring offset between jobs.

Errors
~~~~~~

Every line the fetcher reads must lie inside the ring, at a byte offset below ``ring_size``. A
chunk line, record line or state line outside the ring is not read. The first primitive that
needs it and every later one of the same tile are dropped, the tile still gets its BK_TILE_END
with ``read_error`` set, and ``ptr_error_valid_o`` pulses with ``ptr_error_o`` =
{``CLIENT_FETCH``, ``AXI_DECERR``, ``ring_base`` + the line's byte offset}. A read that returns
SLVERR or DECERR on either beat ends the tile's list in the same way from the first primitive that
needs the line, without a pointer error report (the memory switch records it). A state record
whose read failed is not kept in the cache, so each primitive that names it ends its tile's list.
The primitives before the error are delivered normally, and the following tiles are not
affected.

A tile reports at most one pointer error. When its first failing primitive fails on a pointer
outside the ring, the tile reports exactly one, which may name that pointer or another bad pointer
further on in the same list, because the fetcher reads ahead of the point where the list ends.

A failed read is recorded in ``AXI_ERROR``, and raises ``IRQ_AXI_ERROR``, when its response
arrives, not when the rasterizer reaches the tile. Because the fetcher follows the lists of up
to eight tiles ahead and reads records and state records ahead within a list, the failure that
``AXI_ERROR`` keeps need not be the first in tile and list order. It can belong to a later tile
of the job, or to a line that the same tile's list would need only after the point where it
ended: the record or state record of a later entry, or a later chunk line. Only lines whose
address comes from lines read without error can be read this way, so the records named in a
failed chunk line, the chunks after a failed next-chunk dword and the state record named by a
failed record are never read. Such a failure changes nothing else, and the list still ends at
its first failing primitive.

A header line outside the ring is not read, and a header line whose read fails reads as eight
empty bins. Neither is reported by the fetcher.

Reset
~~~~~

A reset abandons every job, command, descriptor and read in flight, and slots are handed out again
from slot 0 as described under tile slots. The touched bits need no clearing, because a pass's first
job rewrites all of its own. Responses to reads issued before the reset must not arrive afterwards,
as stated for the block.

Reads done
~~~~~~~~~~

``job_reads_done_o`` pulses once per job, in job order, when every read of that job has
returned both beats: header lines, chunk lines, records and state records. The list writer may
then reuse the ring.

Memory tags
~~~~~~~~~~~

Client 2 has 256 tags. Chunk, header and state reads use a fixed tag per buffer slot, and a
record read takes any free tag of its range. At most one read is in flight per tag.

Read data comes back on two lanes, one per AXI port (``rd_rsp_valid_i[p]`` and
``rd_rsp_i[p]``), and the fetcher takes a beat on each lane in every cycle. Lane p carries only
beats of reads whose line went to port p, so both beats of a read come on one lane, and beats of
different reads may arrive in any order on either lane. The fetcher takes any mix of tags on the
two lanes in one cycle. Header beats go on to the scheduler one per cycle on ``hdr_rsp_o``, and
when both lanes hold header beats the lanes take turns, so the order of header beats of
different lines is free, while the two beats of one line stay in order.

========= ======================================
Tags      Reads
========= ======================================
0-175     Records (one line each)
176-223   List chunk lines
224-239   Header lines
240-255   State records (one per cache line)
========= ======================================
