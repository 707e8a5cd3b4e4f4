Lists and rings
~~~~~~~~~~~~~~~

The list writer turns the binner's beats into per-bin lists in memory. Each pass brings its own
ring (``ring_base``, ``ring_size`` of ``pass_state_t``). The writer places a parameter record per
primitive, a state record whenever the back-end state changed, and a chain of list chunks per bin
into the ring, then writes a header per bin at the start of the ring and hands the ring to the
back end as a job. All of it goes out through memory client 1 as 64-byte line writes. When the
ring runs out in the middle of a pass, the writer hands over what it has as a partial job, waits
until the back end has read it, and starts the ring again.

Ring layout
^^^^^^^^^^^

Offsets below are byte offsets from ``ring_base``, and a ring line is an offset divided by 64.
The pass's bin grid is Bx = ceil(width / 32) by By = ceil(height / 32) bins, and the ring starts
with the header array, one 8-byte header per bin. The header array takes
H = ceil(Bx x By x 8 / 64) x 64 bytes. Everything else is allocated after it.

Allocation is a bump pointer that starts at offset H at the start of every job and moves forward
in whole lines. Three kinds of item are allocated:

================ ======================================= ==========================================
Item             Size                                    Allocated
================ ======================================= ==========================================
State record     64 bytes                                With the first record after a state change
Parameter record 64 bytes (``REC_SCREEN``) or            At the primitive's first beat with a hit
                 128 bytes (``REC_HOMOGENEOUS``)
List chunk       min(64 << k, 1024) bytes for the k-th   When an entry finds its bin without room
                 chunk of a bin in the job
================ ======================================= ==========================================

An item of n bytes at offset A fits when A + n <= ``ring_size``. The writer never writes at or
above ``ring_size``.

Allocation order
^^^^^^^^^^^^^^^^

Beats are taken in stream order. The hits of one beat come from one 2x2-bin step of the binner,
so no two of them share a bin parity (bx bit 0, by bit 0), and a primitive hits each bin at most
once. Within a beat that needs allocations, the order is:

#. the state record, when the primitive needs its records and the current state has no state
   record in this job. It fits or fails together with the parameter record that follows it, as
   one item of 128 or 192 bytes;
#. the parameter record, when this is the primitive's first beat with a valid hit in this job;
#. one chunk for each valid hit, in hit index order (``hit[0]`` first), whose bin has no chunk yet
   in this job (chunk 0) or whose current chunk is full (the next chunk).

For example, a screen-path triangle right after a state change, with two hits in its first beat
on bins that are both empty, allocates the state record at A, the record at A + 64, and chunks at
A + 128 and A + 192.

A state change is an ``FE_STATE`` beat. Every ``DRAW_STATE`` of a valid pass is a state change,
so the next primitive with a hit writes a new state record, even when the state is unchanged.
After reset, at the start of every pass and at the start of every job, no state record is
present, so the first primitive with a hit writes one. The state record holds the state most
recently received on the state port before the primitive's first beat (all zero after reset if
none was received).

Records
^^^^^^^

A state record is one ``state_record_t`` line: the ``be_state_t`` in its low bits and zero above.

A parameter record is the ``record`` field of the primitive's first beat, with ``state_line`` set
to the ring line of the current state record. A ``REC_SCREEN`` record is bits 511:0 of ``record``
as a ``screen_record_t``, written in one line. A ``REC_HOMOGENEOUS`` record is all 1024 bits as a
``homog_record_t``, bits 511:0 in its first line and bits 1023:512 in the next. Every other bit is
copied unchanged. A primitive with no valid hit in any beat writes nothing and allocates nothing.

List chunks
^^^^^^^^^^^

Each bin's list in a job is a chain of chunks. The k-th chunk (k from zero) has
min(64 << k, 1024) bytes and holds bytes / 4 - 1 list entries (15, 31, 63, 127, then 255)
followed by one dword that is the ring byte offset of the next chunk. Entries fill a chunk from
byte 0 in submission order, so entry j of the chunk is at chunk offset 4 x j. A new chunk is
allocated only when an entry arrives for a bin whose current chunk is full. The next-chunk dword
is written at that moment. It is not written for the last chunk of a bin, and the dwords past
the last entry of the last chunk are not written either, so those bytes keep whatever the memory
held.

A list entry is a ``list_entry_t``:

===== =========== ==============================================
Bits  Field       Value
===== =========== ==============================================
25:0  record_line Ring line of the primitive's parameter record
26    kind        ``record_kind_e`` of the record (``REC_SCREEN`` 0,
                  ``REC_HOMOGENEOUS`` 1)
31:27 reserved    Zero
===== =========== ==============================================

Each primitive adds exactly one entry to the list of each bin it hits, so a bin's entries are in
submission order and the primitives of one bin share no entry.

Headers and bin order
^^^^^^^^^^^^^^^^^^^^^

At the end of every job the header array is written. Header i, at ring offset 8 x i, belongs to
the i-th bin in the pass's bin order, and holds a ``bin_header_t``: ``head_chunk`` (bytes 3:0,
the ring byte offset of the bin's chunk 0) and ``entry_count`` (bytes 7:4, the number of entries
in the bin's list). A bin without entries in the job has an all-zero header. Header lines are
written whole, and the bytes after the last header in the last line are zero.

======================= ===================================================================
``tile_order``          Bin order
======================= ===================================================================
``ORDER_ROW_MAJOR``     Rows from top to bottom, each row from left to right
``ORDER_SERPENTINE``    Rows from top to bottom, even rows (by even) from left to right and
                        odd rows from right to left
``ORDER_MORTON``        4x4-bin super-tiles walked row-major, ceil(Bx / 4) per row. Inside a
                        super-tile bin n (0 to 15) is at x = n[2] n[0], y = n[3] n[1] (Z order,
                        x bit 0 least significant). Bins outside the grid are skipped, so the
                        array still holds exactly Bx x By headers
======================= ===================================================================

For example, a 100x40 area has Bx = 4, By = 2. In Morton order its header array lists the bins
(0,0), (1,0), (0,1), (1,1), (2,0), (3,0), (2,1), (3,1) as (bx, by).

Memory writes
^^^^^^^^^^^^^

Every write is one line at address ``ring_base`` + 64 x ring line (modulo 2^40) with a tag that
is not reused before its B response has returned. Records, state records and header lines are
written whole with every strobe set. List entries and next-chunk dwords are gathered in
write-combining lines, and a list line is written with strobes on exactly the dwords that were
gathered since it was last written. A list line may therefore be written several times in a job,
each time with other strobes, and the order of writes between lines is free. Nothing is read.

Write traffic
^^^^^^^^^^^^^

The front end can bring the writer one triangle every two clocks. A port takes one 32-byte beat
per clock, so with write ready high 70% of the time the two ports take 44.8 bytes per clock, and
at the front-end rate the writer may put at most 89.6 bytes on the bus per triangle. Every line
write counts as 64 bytes whatever its strobes. The limit applies to a coherent mesh, such as rows
of 10-pixel cells sweeping a 1920-pixel-wide area, whose list lines fill up before they are
written. Scattered triangles leave most list lines partly filled when they are written, so they
take more bytes per triangle and can hold the front end below one triangle every two clocks. The
tile stores use the same write channels, so the limit holds while the back end is not storing.

Jobs
^^^^

A job is handed over after the header array of the job has been written and every write of the
job has its B response. The writer then pushes a ``job_t`` into its two-entry queue toward the
tile scheduler:

=============== ==================================================================
Field           Value
=============== ==================================================================
pass            The pass's ``pass_state_t`` as received
job_id          Number of jobs pushed since reset, starting at zero
first_of_pass   One for the first job of the pass
partial         One for a partial job
last_of_pass    One for the job that ends the pass (then ``partial`` is zero)
error           One when a ring error occurred in this job or a B response of one of
                its writes was ``SLVERR`` or ``DECERR``
=============== ==================================================================

A pass always ends with one job, also when it has no draws (its headers are then all zero).

The writer waits for the back end only before it restarts a ring inside a pass (below). It does
not wait at the start of a pass, so it writes the lists of a pass while the back end may still
be reading the lists of earlier passes. Passes that can be in flight together must therefore use
rings that do not overlap. Software may reuse a ring, or any part of one, for a later pass only
once every earlier pass that used it is done. It moves ``CMD_WPTR`` past the later pass's
``PASS_BEGIN`` only after it has seen ``IRQ_PASS_DONE`` for the earlier pass, or after
``CMD_RPTR`` has passed the earlier pass's ``PASS_END`` and ``STATUS.IDLE`` then reads one. A
reset also ends every pass, so any ring may be reused after it. Two rings used in turn are not
enough, because the writer's queue and the tile scheduler hold up to four jobs between them.

Partial render
^^^^^^^^^^^^^^

When an item does not fit and the job holds records of a primitive other than the current one,
the writer renders partially. The hits of the current beat before the one whose item failed are
listed in the current job (the records count as belonging to the first valid hit). The failing
hit and every later hit of the beat are listed after the ring restarts, even a hit that could
have used room left in its bin's chunk. Items that did fit before the failing one have been
written, so the records may be in the old ring without any entry pointing to them.

The writer then writes out its combining lines, writes the header array, waits for every B
response, and pushes the job with ``partial`` = 1 and ``last_of_pass`` = 0. ``partial_o`` pulses
for one clock at that push, and ``partial_irq_o`` with it when the pass's ``partial_irq_en`` is
set. The writer next waits until ``job_reads_done_i`` has pulsed for this job. It counts the
pulses, which come once per job in job order. Then the ring restarts: allocation starts again at
offset H, every bin is empty, and no state record is present. The writer rewrites the current
state record and the primitive's parameter record and goes on with the failing hit. The next job
of the pass has ``first_of_pass`` = 0.

Every primitive is therefore listed exactly once in each bin it hits, across the jobs of the pass,
and each bin keeps submission order within every job and across them.

Errors
^^^^^^

The first two cases below are ring errors. A ring error pulses ``ring_error_o`` for one clock and
sets ``error`` in the current job.

========================================= =================================================
Case                                      Outcome
========================================= =================================================
``ring_size`` < H at ``FE_PASS_BEGIN``    Nothing of the pass is written, headers included.
                                          The pass's beats are consumed and its job is
                                          pushed with ``error`` = 1
An item does not fit and the job holds    The hits before the failing one are listed as
records of no other primitive             above. Nothing else of the pass is allocated or
                                          written, but the headers are written at the end
                                          of the pass, and the job completes
A hit outside the bin grid                The hit is dropped
A B response with ``SLVERR`` or           ``error`` in the job, nothing else
``DECERR``
========================================= =================================================

The configuration check of the command processor rejects a ring that cannot hold the headers,
one state record, one 128-byte record and one chunk per bin, so the first two cases do not occur
for a pass that was accepted.

Reset
^^^^^

After reset the writer takes beats, passes and states at once. Jobs are numbered from zero
again. The bin table is cleared in the background from entry 0 upward, one entry of each of the
four banks in every clock in which the table is not otherwise in use, and the writer keeps a mark
of how far the table is clear. A pass uses ceil(Bx / 2) x ceil(By / 2) entries of each bank.
When that is more than the mark, the pass waits after its ``FE_PASS_BEGIN`` until those entries
are clear. For example, a 1920x1080 pass (60x34 bins) uses 30 x 17 = 510 entries, so when it
begins right after reset its first hit is listed about 510 clocks later. Once all 2048 entries
are clear, no pass waits again until the next reset.

Every header dump clears the entries it reads, so no job sees entries of an earlier one. The
writer reads no memory and relies on no RAM contents.

Ports
^^^^^

================== ====== ==================================================================
Port               Dir    Description
================== ====== ==================================================================
beat_*             in     ``bin_beat_t`` stream from the binner
pass_*             in     ``pass_state_t``, one per ``FE_PASS_BEGIN`` beat, taken with it
state_*            in     ``be_state_t``, one per ``FE_STATE`` beat, taken with it
wr_req_*           out    Line writes, client 1
wr_rsp_*           in     B responses by tag, any order, never back-pressured
job_*              out    ``job_t`` toward the tile scheduler
job_reads_done_i   in     Pulse per job, in job order, once the back end has all its reads
partial_o          out    Pulse per partial render
partial_irq_o      out    Pulse per partial render when ``partial_irq_en`` is set
ring_error_o       out    Pulse per ring error
busy_o             out    ``STATUS.BUSY_LIST``, as defined with the register
================== ====== ==================================================================
