Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had only the requirements and
the plan. A second reading of the plan later found six more cases. The tile buffer hand-off,
which changed the architecture later, was reviewed the same way from the specification alone,
and so was the load run-ahead that followed it. Every finding that held is listed here with the
fix that went into the plan and the test or run that covers it. The known-issues list
(``dv/known_issues.txt``) says which of these tests still fail or miss a target.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - A pass with depth clear and depth store left stale depth in tiles without geometry. After
       a partial render, a tile drawn only before the flush was never resolved at 4x MSAA, and a
       tile drawn only after it loaded spill memory that nobody wrote.
     - High
     - A touched bit per tile across a pass's renders chooses between a load from the spill
       surfaces and the pass's load operation. The last render loads, resolves and stores
       touched empty tiles, and cleared empty tiles get clear values on every stored attachment.
     - Top-level tests top_ring_exhausted (two partial renders in each of two passes) and
       top_ring_exhausted_msaa (the same at 4x with resolve, run with ``LONG=yes``).
       Tile-scheduler unit test of the touched decisions, including a pass with no draws that
       clears and stores depth. Resolve unit test of touched and loaded empty tiles.
   * - R2
     - The bin tail table relied on an epoch field. From random power-up contents, or after 2^k
       jobs, stale entries read as live and lists were appended into reused memory.
     - High
     - The header dump clears every entry as it reads it, and no epoch is kept. After reset the
       table is cleared in the background behind a clean mark, and a pass waits only until the
       entries of its own bin grid are clear.
     - List-writer unit test from random RAM contents with many jobs of alternating area sizes,
       and ``list_writer_start`` with passes right after each reset over alternating areas.
   * - R3
     - The writer reset the ring once lists were fetched, while record reads were still in
       flight, so the last tile could read a rewritten record or a stale cached state.
     - High
     - The ring is reset only after the data of every read of the partial job has returned, and
       the state-record cache is invalidated at every job start.
     - List-writer unit test of partial renders with a delayed read-done signal. Top-level
       top_ring_exhausted, whose first draw covers every tile and whose later draws change state
       across the flushes.
   * - R4
     - A reset in the middle of a write burst left the AXI slave waiting for the second beat,
       and stale read data filled reissued tags.
     - High
     - The specification allows two ways: quiesce, then reset the block alone, or reset the AXI
       fabric and the shader with the block.
     - Top-level top_reset_together and top_reset_quiesce: a reset in mid-traffic each way,
       an APB and a vertex access in the first cycle after reset, and a full frame checked
       afterwards. Register unit test of accesses 0, 1 and 2 cycles after reset.
   * - R5
     - A 2912x2880 area (91x90 bins) needs 2070 entries in one tail-table bank of 2048, so lists
       merge.
     - Medium
     - The area must satisfy ceil(Bx/2) x ceil(By/2) <= 2048, checked at pass start.
     - Command-processor unit test: 3840x2160 accepted, 2912x2880 rejected with a configuration
       error and nothing written.
   * - R6
     - The pending-late count fell at retire, before the late write committed, so an opaque group
       one cycle later was tested against old depth.
     - High
     - One shared depth and stencil read-modify-write pipeline with an arbiter and forwarding
       across both streams. The count falls when the late write commits.
     - Depth unit test of a discard-draw group followed at once by an opaque group at the same
       quad on every arbiter timing; top-level two out-of-order groups to one pixel with the
       older one discarded.
   * - R7
     - A buffer went to the resolve unit only after the tile's last group retired, so two-layer
       tiles left the rasterizer at 68% with gaps near 60 cycles.
     - High
     - Groups carry their buffer, the next tile starts once the current tile's last group is
       issued, and the store runs block by block as blocks drain.
     - Top-level ``top_perf_raster_40`` and ``top_perf_raster_120``: raster rate and the gap
       between non-empty tiles on four opaque full-screen layers. Both meet their targets.
   * - R8
     - Hierarchical Z rejected blocks whose samples fail depth and so skipped their stencil
       depth-fail operation.
     - Medium
     - No hierarchical-Z rejection for a draw whose stencil fail or depth-fail operation writes
       stencil.
     - Depth unit test: back faces with depth-fail increment behind existing depth, with
       hierarchical Z on, against the reference.
   * - R9
     - With one tile of prefetch each tile waited for a chunk read and then its record reads, so
       short tiles left the rasterizer idle.
     - High
     - The fetcher walks the chains of up to eight tiles ahead with about 20 KB of record buffer.
     - Fetcher unit test: primitives per clock on 40-triangle tiles and on a 300-triangle tile at
       150-cycle latency.
   * - R10
     - Write combining in a few flop lines did not keep lines open for a mesh row across many
       bins, and the budget ignored the concurrent tile store.
     - High
     - 128 combining lines in a 1R1W RAM indexed by bin, at most 72 bytes per triangle, and the
       target measured with the back end idle.
     - List-writer unit test list_writer_perf: bytes written per triangle on a sweeping strip
       and on scattered triangles. Top-level ``top_perf_front_bins`` and ``top_perf_front_mesh``:
       front-end rate at 70% AXI ready, which meets its target.
   * - R11
     - Two iSLIP iterations in one clock took about 3.0 ns before clock-to-Q and setup.
     - Medium
     - The iterations are pipelined: the second works a cycle later on what the first left
       unmatched.
     - Switch unit test of the bounded wait in simulation, and the bounded-wait proof of the
       pipelined scheduler (``make formal``). Synthesis of the switch alone at 3.125 ns
       (``make synth SYNTH_TOP=dm_mem_switch``) meets timing.
   * - R12
     - The holding buffer was sized at 128 x 1 KB although a beat is 128 bytes.
     - Low
     - Sized at 128 beats of 128 bytes (16 KB).
     - Scoreboard unit test of holding-slot accounting.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S1
     - A vertex outside the guard band scaled to 24 significant bits keeps about three bits of
       W, so its edges move by tens of pixels (a vertex at x = 10000 with w = 1.1 moves to
       x = 11000).
     - High
     - Homogeneous triples keep 42 bits, at least 16 more than the largest component, and only
       the finished edge coefficients are reduced, by one shift per edge with truncation toward
       zero.
     - Rasterizer unit test: homogeneous coverage against a double-precision clip-then-rasterize
       reference, and edges shared between screen-path and homogeneous triangles covered once.
       Setup unit test of the reduced edges against the exact reference.
   * - S2
     - An FP32 depth plane built from the adjugate's constant terms cancels catastrophically: a
       10-pixel sky triangle at z = w = 1 gets depth 1.000019 and is rejected by the [0, 1] test.
     - High
     - The plane is anchored at vertex 0 with its depth and two FP32 slopes, evaluated exactly in
       fixed point. When every vertex has 0 <= z <= w the sample depth is clamped instead of
       rejected.
     - Setup unit test of the far-plane triangle; depth unit test of clamp against reject.
   * - S3
     - A discard draw holds all 128 tags with late groups. Early groups that wait for a tag
       inside the shared depth pipeline stall it, and the late groups need that pipeline to
       retire.
     - High
     - A group enters the depth pipeline only after taking its tag and holding slots, and only
       when the output has room. A dropped group gives them back.
     - Depth and scoreboard unit tests of the 128-late-group case.
   * - S4
     - With 16x16 tiles and two partial renders, one touched bit per bin makes the second tile
       of a bin load memory that no render stored.
     - High
     - One touched bit per tile (up to 32768), cleared at the pass's first job.
     - Tile-scheduler unit test over partial, partial and last renders with 16x16 tiles.
   * - S5
     - Idle ignored the shader and started draws, so after a stop and a reset of the block alone
       an old return was accepted for a reissued tag, and a new draw took the old draw's vertices.
     - High
     - A stop finishes every started draw, and idle requires no group in the shader and no
       started draw with vertices left, besides no AXI transaction.
     - Register unit test of the idle bits. Assembly unit test that the vertex port takes only
       vertices of draws taken from the command port. Top-level top_reset_quiesce: stop, wait
       for idle and reset in traffic.
   * - S6
     - A block's in-flight count fell at retire, so the resolve unit could store the block before
       its last retired group reached the tile buffer.
     - High
     - The count falls when the blend unit commits the group's writes, or drops the group.
     - Scoreboard unit test of block counts against commits. Every top-level scene stores its
       tiles under random shader latency and compares memory with the model.

Tile buffer hand-off review
---------------------------

The store now runs in drain order at 32 B/clk, and a tile that loads nothing takes its buffer
block by block as the store reads the previous tile out. The review worked cases through the
rules as written. Where a case did not hold in the RTL, the rule it needed was written into the
specification and the case kept as a regression. Rows H8 to H11 come from a later review of
the early load that fixes H5, worked from the specification without the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - H1
     - The next tile of a buffer is taken in the clock after the read-out while the fast-clear
       mark of a read-out block is held back a clock by a clear or by the other buffer's mark.
       The store then reads the previous tile's words, and the buffer is freed with marks owed.
       The review's wider cases (a tile with no groups, a pass change with other clear values)
       did not hold, because the store already waits for the previous tile's read-out.
     - High
     - The store takes a buffer's next tile only when every block of the buffer is ready.
       Assertions that no clear replaces owed marks and no buffer is freed with marks owed.
     - ``resolve_handoff`` seed 1 (failed before the fix), and every resolve test checks at each
       free that every block of the buffer was ready.
   * - H2
     - A pair with no line to store (blocks below a 1080-line area, or a pass that stores
       nothing) is never read out, so the next tile's groups wait forever.
     - High as reported, not in the RTL
     - Lines outside the area are skipped, and a pair with no line is read out once it has
       drained. The specification says so.
     - ``resolve_handoff`` scenes with the bottom tile row 1 to 4 lines deep and a scene that
       stores nothing.
   * - H3
     - Groups of ready blocks overtaking a waiting group in front of the depth unit would break
       the rasterizer's order, and a marker overtaking would let a pair be stored without a
       group's colour.
     - Medium as reported, not in the RTL
     - No group waits for its block at the rasterizer now (architecture, Groups that wait behind
       the shader), so groups keep the rasterizer's order and the marker stays last. A group that
       tests depth or stencil in a block that is not ready is tested late.
     - Assertion ``a_early_block_ready`` in ``dm_tbr``, the top-level tests.
   * - H4
     - A gap measured only between tiles could hide raster cycles lost to blocks that are not
       ready yet.
     - Medium
     - None in the design. The raster rate is measured over the whole scene beside the gap.
     - ``top_perf_raster_40`` and ``top_perf_raster_120`` print the raster rate with the gaps,
       and ``top_load_gap`` judges the rate of its two loading scenes at shader latency 40.
   * - H5
     - Tiles that load wait until the previous tile of their buffer is read out and then for
       their own load, so a render that loads every tile (the last render after a partial one)
       loses by the review's count about 150 to 190 raster cycles per tile change with 32x32
       tiles that load colour and depth.
     - Medium
     - A tile of the stored tile's size takes its buffer and issues its load at once. Its lines
       wait in the 128-line load RAM until their block pair is read out and marked, the load is
       walked a block row at a time, and a block is ready once its row has landed. Colour and
       depth lines are written by two engines in the same clock. A tile of another size still
       waits for the whole read-out.
     - ``top_load_gap``: at most 220 cycles (mean 66.9) at shader latency 40, from 611 (mean
       293), still above 16 and listed in the known-issues list. Assertions ``a_scatter_prepared``
       and ``a_scatter_owed`` in ``dm_resolve_load``, ``a_early_block_ready`` in ``dm_tbr``.
       ``resolve_rate`` for 1x loads (27.1 B/clk).
   * - H6
     - The hand-off state after reset was not specified, and read-out flags reset to zero
       would hang the first tile.
     - Low as reported, not in the RTL
     - Every block is ready after reset and no tile is stored. The specification says so.
     - The reset scene of ``resolve``, ``top_reset_together``, ``top_reset_quiesce``,
       ``top_reset_random``.
   * - H7
     - The specification did not say what drained means, when the store takes a tile, the
       timing of the hand-off signals, how the tile buffer ports are shared during the overlap,
       or whether depth and stencil clear values have two sets.
     - Low
     - Each rule is stated in the surfaces and tiles sections.
     - Read against the RTL by its designer. No separate test.
   * - H8
     - A tile's early load fills the 128-line load RAM while the store of the buffer's previous
       tile waits for a slow write path. A 32x32 4x tile with four layers and depth needs 320
       lines for one block row.
     - None found
     - None. Lines enter the load RAM in command order, and each waits only for the read-out of
       an earlier tile or for an earlier job's acknowledgements. The read-out needs nothing from
       the load, so the wait has no cycle.
     - ``resolve_handoff_load``, which loads every attachment behind the slow write path
   * - H9
     - Load lines return out of order across block rows, within a few clocks of their request
       or with SLVERR, and a reset comes while lines wait in the load RAM.
     - None found
     - None. A row is loaded only after every walked line of it is written, and an errored
       line is scattered like any other.
     - ``resolve_handoff_load`` with reads answered in 1 to 5 clocks on odd passes, one beat in
       32 with SLVERR and a reset in 3 of its 12 passes
   * - H10
     - A pass change, another tile size or the first tile of a new job takes the buffer during
       the read-out.
     - None found
     - None. A pass belongs to a job, and no load of a job is issued before every store of the
       earlier jobs is acknowledged, so such a tile is only cleared early, as in H1.
     - Reasoned only, because the unit testbench runs one pass per scene
   * - H11
     - The hand-off scenes cleared every attachment, so the early load behind a slow store was
       reached only in the random scenario at 70% ready and a 150-clock memory.
     - Medium (verification)
     - The loading hand-off scene was added.
     - ``resolve_handoff_load``

Load run-ahead review
---------------------

Tile loads now run ahead of the buffer hand-off. The resolve unit walks a tile's load while the
previous tile of its buffer is still rendering, issues each read once the 192-line load RAM has
a credit for it, and reports a block ready as soon as its own lines are written. The change was
reviewed from the specification and the requirements alone. The cases worked were a load issued
while the buffer's previous tile renders (also behind an empty tile and a tile that loads
nothing), the load RAM full behind a slow write path, a job boundary after a partial render,
tiles of different sizes back to back in one buffer and across both, a reset in mid-load both
ways with an access in the first cycle after it, and the gap and load rate at a 190-cycle memory
with 70% ready. No fault was found in the reset cases, in the order of a write response and a
later read of the same line (a line always hashes to one port, and the read is issued after the
B), or in tiles of another size, whose loads the job rule keeps behind the previous pass's
read-out. The credit count holds for 32 B/clk. One block row of colour and depth is 32 lines at
1x in 32x32 and 32x16 tiles, 16 in 16x16 tiles, 128 at 4x in 32x32 and 32x16 tiles and 64 at 4x
in 16x16 tiles, so the documented sum gives 132, 116, 228 and 164 lines. The 228 does not fit,
but a 4x tile is read out at the same 32 B/clk as it is loaded. With 192 credits a read is
issued about 384 clocks before its data is needed and lands after about 200, so the lane stays
busy in every case once the credits no longer wait for the tile's own hand-off (H12).

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - H12
     - A tile whose load is larger than the load RAM waits for its own hand-off. In a 4x pass in
       32x32 tiles with one RGBA8 target and depth, a touched tile loads 512 lines, 128 per
       block row. Its walk issues 192 reads and stops for credits. The lines land and wait for
       the tile to be handed its buffer, but the command enters the four-entry hand-off queue
       only once its walk has ended, so no credit comes back and the unit hangs with the
       buffer free. A 1x tile with two RGBA16F targets and depth (320 lines) hangs the same
       way.
     - High
     - The case is in the documents only. The RTL already pushes the command into the hand-off
       queue in the clock its walk starts, and the hand-off never waits for the tile's own
       load. The surfaces section now says so.
     - ``resolve_rate`` loads 4x 32x32 RGBA8 tiles of 256 colour lines each, more than the 192
       lines of the RAM, back to back at 32.0 B/clk (passes). A tile that also loads depth at
       4x is not run by a directed test
   * - H13
     - The store takes a tile once every block is read out and cleared, which is how the
       hand-off rule defines ready, and the load is not part of it. The first tile after reset
       is 1x 32x32, loads colour and depth (128 lines) and has one triangle, in block 0. At a
       150-cycle memory row 0 has landed about 220 clocks after the walk starts, the group
       commits about 45 clocks later and the tile drains, while rows 2 and 3 land until about
       412. The store takes the tile, writes clear values where the late lines belong and frees
       the buffer. The next tile of the buffer flips the generation bit, so the late lines no
       longer match the owner. They stay at the head of both scatter engines, the tiles behind
       them never become loaded and the rasterizer waits forever.
     - High
     - The case is in the documents only. The RTL's store takes the next tile of a buffer only
       when ``block_ready_o`` is high for every block, and a block is not ready while lines of
       its load are owed. The surfaces section now says so.
     - ``resolve`` (seeds 1 to 20) and ``top_load_ahead`` load tiles behind slow memory and
       pass. No directed case answers the last block rows of a one-triangle tile after it
       drains (a weakness line of the known-issues list)
   * - H14
     - The first tile of every job waits for the last store of the job before it. After a
       partial render, job J ends with tile A and job J+1 starts with tile B, both 1x 32x32
       with colour and depth, and B is touched. B's walk starts only after A has been read out
       and written (256 clocks) and A's last write response has come back (at least 156 clocks
       at a 150-cycle memory). B's first load line then needs at least 157 clocks and its row
       0 another 63. B's first group comes about 630 raster cycles after A's last, against the
       16-cycle target, at every resume of a partial render.
     - Medium
     - Within a pass, loads and stores are ordered by tile rather than by job. The resolve unit
       keeps, in command order, the tiles of earlier jobs whose stores are not all
       acknowledged (only the commands it holds and the tiles with writes in flight). A tile's
       load or store waits only while the oldest of them comes at or before that tile in the
       pass's tile order. A new pass keeps the job rule. The ordering table gets a row for a
       load and the store of the same tile by an earlier job of the same pass.
     - Fixed as proposed, except that a command waits on the same tile rather than on the tile
       order. The resolve unit keeps an order table of 16 flop entries (``dm_resolve_order``),
       one a command from the clock it is taken until every write of its store is
       acknowledged. A load when its walk would start, and a store, an empty tile's clear lines
       or its streamed resolve when the store stage takes the command, wait while the job
       before has an entry for the same tile, and in the first job of a pass while that job
       has any entry. ``top_load_gap_resume`` measures 1 and 1 raster cycles at the two resumes
       of a three-job pass. ``resolve_order`` runs passes of one to twenty-four tiles in two or
       three jobs behind a slow write path and fails on any line read or written while an
       earlier write of its tile is unanswered
   * - H15
     - The walk runs at most one tile ahead per buffer, which does not cover the round trip
       for small tiles. Take 16x16 tiles at 1x with one loaded RGBA8 target, no depth and three
       opaque layers (48 raster clocks per tile), shader latency 40 and the memory at 190.
       Tile k is walked only once tile k-2 has its buffer, so only after tile k-4 has drained.
       Counted from the start of tile k-4, its last group leaves at 47, it drains at 88, the
       buffer is freed at 89 and handed to tile k-2 at 90. Tile k's first read goes out at 91
       and is on AXI at 95, its first beat returns at 285 and reaches the unit at 288, the
       eighth line of row 0 is in at 302 and block 0 is ready at 303 at the earliest. That is
       a mean of 75 clocks per tile, a gap of at least 27 raster cycles (17 at a 150-cycle
       memory), while the lane and the store each need only 32 clocks per tile.
     - Medium
     - Each buffer keeps a two-bit generation. The walk of a tile waits until the tile two
       before it in the same buffer (tile k-4) has been handed its buffer, and the resolve unit
       holds two more commands. The same count then spreads 303 clocks over six tiles.
     - Not fixed. ``top_load_gap_small`` measures gaps of up to 173 cycles (mean 81.8) with
       memory at 190 and the same at 150, and fails (a line of the known-issues list). Traced
       tile by tile, the count above does not describe the bound, because a buffer is freed
       only when its tile's last group has committed, 146 to 225 clocks (mean 178) after the
       tile's marker: early depth 18, interpolation 40, the shader up to 63, retire 6, 20 to 75
       waiting at blend's input behind reads of the same word (the layers keep alpha, so every
       write reads its word) and blend 16. The next tile's first group then waits 42.5 clocks
       for the read-out of block pair 0 and the scatter of its first load row. A buffer serves
       a tile every 278 clocks, so two buffers give one every 139 and a mean gap of
       (178 + 42.5 - 57) / 2 = 82. Meeting 16 needs about five tiles in flight. The change
       this calls for places a 16x16 tile in one quadrant of a 32x32 buffer, so that a buffer
       holds four small tiles with their own free flags, generations and block counts. It
       spans the scheduler, rasterizer, scoreboard, resolve unit and tile buffer and was not
       attempted

The order table was reviewed in turn, from the specification and the requirements alone, by
working the cases of the load review above through the new rule, together with passes of one
and two tiles, a resumed tile that was not touched, 4x tiles with streamed resolves and the
table full of one-line tiles. No fault was found in the rule as built. The faults were in the
documents, and each was fixed there. The review gave the five ``top_order_*`` scenes, which
passed on the job rule before the change and on the tile rule after it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - H16
     - The interface's ordering table orders a continuing job's load or store only after the
       store of the same tile by the job before, but the surfaces section still gave the job
       rule in the load walk's conditions, after reset and under ordering and completion. A
       testbench built from the specification would check the stricter rule.
     - Medium
     - The three places now give the tile rule within a pass and the job rule for the first
       job of a pass, and still say that a resumed partial render loads what the job before it
       stored.
     - A document fault, so no test fails on it. ``top_order_resume_small`` and
       ``top_order_untouched`` pass under both rules
   * - H17
     - The tiles section said the resolve unit holds up to six commands, and the architecture
       now counts eight (two in the input queue, four waiting for their buffer and two in the
       store queue), which sizes the order table.
     - Low
     - One figure, eight, in both places.
     - None needed
   * - H18
     - The first text of the order table argued that the write counts are exact only for
       partial renders, but the job rule of a new pass and ``job_stored_o`` also wait on the
       entries of a last render (4x and RGBA16F resolves complete lines out of walk order). An
       entry that retires early would let the next pass's loads overtake a store.
     - Medium
     - The architecture now says why the job's last entry is exact: the next pass admits no
       stored line until every entry has retired.
     - ``top_order_resume_msaa`` (384 and 768 next-pass loads, RGBA8 and RGBA16F) and
       ``top_order_pass_sizes`` pass
   * - H19
     - A 4x tile stores 512 or 768 lines, more than the 256 store tags, so an entry's write
       count and the acknowledge pointer must be wider than a tag, and a tag may be issued
       again only once the pointer has passed its previous use. The text said neither.
     - Low
     - The architecture gives both widths and the reuse rule, and an assertion in
       ``dm_resolve_order`` fails if a tag is issued while its response bit is still set.
     - ``top_order_resume_msaa`` and ``resolve_order`` pass with the assertion live
   * - H20
     - The 16-cycle resume gap cannot be met when the resumed tile's own store is still in
       flight, as in a pass of one or two tiles or a job whose first tiles were the last of the
       job before. By hand the first group comes about 720 clocks after the tile drains at a
       190-cycle memory, under either rule, because the load must read what the store writes.
     - Low
     - None in the RTL, since this is a data dependency. The gap target is measured on a pass
       of 64 tiles (``top_load_gap_resume``), where the resumed tiles are not the ones storing.
     - ``top_order_resume_small`` runs the case for its order but does not measure the gap
   * - H21
     - The reset of the order table was not stated. Entries left from before a reset would
       match the first job after it and hang that job.
     - Low
     - The surfaces section's sentence on a reset during a load now says that the reset also
       clears the order table.
     - ``top_reset_load`` and the reset scene of ``resolve_order`` pass

Tile slot review
----------------

The two tile buffers became eight tile slots. The plan was first reviewed from the requirements
and the plan alone (rows T1 to T5), and the change as written into this specification and the
architecture was then reviewed again from the documents alone, without the RTL (rows S1 to S8).
That second review also checked by a small script that the word addresses of every slot, block,
quad and layer in all five layouts are disjoint per slot and fill each buffer exactly.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - T1
     - Slots counted in bytes overlap. A 1x 32x32 tile with depth fills all 64 words of each
       depth bank, so four 4 KB depth slots in a buffer shared words, and slot 2's early test
       read slot 0's depth. A 16x16 tile at a 1 KB offset overlapped its neighbour's words.
     - High
     - The slot takes the block-index bits that the tile's quads and the pass's layers leave
       free, so 32x32 keeps one slot a buffer, 32x16 two and 16x16 four (one fewer bit in a
       deep pass).
     - ``top_slot_layers`` (32x16 and 16x16, 1x and 4x, one to eight layers, memory image
       against the model), and the bound check ``a_slot_words_disjoint`` in every top-level
       test, which fails when a group touches a word last touched by another slot whose tile
       has not been freed
   * - T2
     - With four slots in a buffer, tiles of two passes with different clear values share it.
       With two clear sets a buffer, pass N+1's clear of depth to 0.0 overwrote the set that a
       sparse tile of pass N still read, and that tile stored 0x000000 in its untouched samples.
     - High
     - Clear values are kept per slot, two sets each, and every fast-cleared word names its
       slot and set.
     - ``top_slot_clears`` (six back-to-back 16x16 passes with new colour and depth clears and
       sparse tiles), the two-slot cases of ``tile_buffer`` and the chained passes of
       ``resolve``
   * - T3
     - From 16x16 1x one RGBA8 target (four slots a buffer) to 16x16 4x three RGBA16F targets
       (one slot), new slot 0 covers the words of old slots 0, 2, 4 and 6, and handed out when
       old slot 0 was freed it was cleared over words that slot 6's store had not read.
     - High
     - A render of another layout waits, before its load is walked, until every block of its
       buffer is read out, every slot of the buffer is free and no load line of the buffer is
       in flight, and is then cleared whole.
     - ``top_slot_layouts`` (eight passes that change tile size and layer count both ways with
       sparse last tiles) and the layout chains of ``resolve``, where the assertion
       ``a_change_read_out`` failed on a copy without the wait
   * - T4
     - The resolve unit held eight commands and stored one tile at a time, so at most three
       tiles held slots, a tile every 93 cycles on 16x16 loading tiles against the 73 that a
       16-cycle gap needs.
     - Medium
     - The unit holds 24 commands (18 in the store queue, two tiles for each slot) and its
       order table 24 entries.
     - ``top_load_gap_small`` at memory latencies 150 and 190
   * - T5
     - Reading at bank width alone does not shorten the read-out, because the next tile of a
       slot waits until a block pair has left, and with small staging pairs leave at the memory
       rate.
     - Medium
     - The store stages its lines in a 40-line RAM (2,560 bytes), sized from the read-out and
       memory rates of that scene, so a pair is read out as soon as its lines are staged, and
       the store writes up to 47 B/clk when both ports have room.
     - ``top_load_gap`` colour and depth at 14.4 pixels per clock (13.46, listed as missed),
       and the store rate of ``resolve_rate``
   * - S1
     - A resumed last render whose empty tiles were all touched by the partial render sends a
       TCMD_EMPTY for each, and each takes an order-table entry and a store-queue place. With
       39 such tiles between two non-empty tiles the second waits for the first one's writes
       to be acknowledged, about 640 cycles, before its load can start.
     - Medium
     - None in the RTL. The commands are needed where the tile has work, and the case is listed
       as a known issue of the gap target.
     - None; worked by hand only
   * - S2
     - The surfaces section gave three rules for when a slot is freed. Built as the first
       (the clock after the tile drains, with no other condition), the next tile's clear takes
       the set of a tile still being read out.
     - Medium
     - One rule, stated once in the surfaces section's slot hand-off. With the hand-over at the
       marker it is the marker of the slot's tile, with the slot's tile before it read out.
     - ``top_slot_clears``, ``top_handoff`` and ``top_slot_two_layer``
   * - S3
     - The layer count that decides a deep layout was not defined where the slot layout is.
       Counted over the enabled targets alone, a 4x pass with a disabled RGBA16F target below
       an RGBA8 one would be taken as shallow while its layers reach address bit 5.
     - Medium
     - The specification already rejects a pass whose enabled targets are not slots 0 to n-1
       (``CFG_ERR_FORMAT``), so the count over the first n targets is exact. The pixel section
       now says so beside the layout.
     - ``top_err_config`` (the gapped-target case) and ``top_slot_layers``
   * - S4
     - The first job of a pass that loads waits until every store of the earlier passes has
       been acknowledged, about 640 cycles after the previous pass's last tile on 16x16 tiles.
       This rule predates the slots.
     - Medium
     - None. The gap target is measured within a pass and at partial-render resumes, and the
       pass boundary is listed as a known issue.
     - None; worked by hand only
   * - S5
     - Handing a slot over at the marker (the next step) loses a marker: the next tile's
       marker can come while the previous tile's issued bit is still set. Its clear would
       also take the set of a tile still being read out.
     - Medium
     - The hand-over at the marker consumes the issued bit when it hands the slot on (the
       store keeps its own issued bit per slot until it takes the tile) and waits until the
       slot's tile before that has been read out. A block's hierarchical-Z range is reset when
       the block is cleared for its next tile.
     - ``top_slot_two_layer`` (every gap at most 16), ``top_handoff``, the hand-over cases of
       ``resolve`` and the cleared-block rejection case of ``depth``
   * - S6
     - The store's tag reuse argument holds only while responses come back within about 500
       cycles of each other, because the writes in flight are counted by responses, not by the
       order table's pointer.
     - Medium
     - A write takes its tag only while the tag is at most 254 past the order table's
       pointer over the answered tags, so a tag is reused only after its previous write was
       answered, at any latency.
     - ``top_store_tag_held`` (one store response held 8000 cycles) and the held-response case
       of ``resolve``
   * - S7
     - The architecture said a 4x tile stores up to 768 lines; with four RGBA8 targets stored
       both ways and depth it is 1536.
     - Low
     - Figure corrected. The 10-bit counts still hold because fewer than 512 writes are ever
       pushed and not acknowledged.
     - None needed
   * - S8
     - The clear values per slot are 8,704 bits of flops, above the 4,096-bit line for arrays
       that the architecture sends through the RAM wrappers.
     - Low
     - Kept as flops, because every bank's read and write merge picks a value in the same
       clock. The architecture states the exception.
     - None needed

Stop, command error and tag review
----------------------------------

A stop inside a pass now leaves the block idle, a command error inside a valid pass ends the pass
at the failing packet, a packet of an invalid pass changes no draw state, and a client uses an
AXI tag again only once its previous transaction has been answered. The change was written into
this specification and the architecture first and then reviewed from the documents alone,
without the RTL, by a reviewer who had no part in it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - C1
     - The tag rule of the AXI ports contradicted the store. The slave holds the write response
       of store tag 5 and answers the others at once, and after 128 further writes tag 5 is
       issued again with the first write still open.
     - High
     - The store issues a tag only when the order table has passed the tag's previous use (row
       S6 of the tile slot review).
     - ``top_store_tag_held``, ``top_read_tag_held`` and the held-response case of ``resolve``
   * - C2
     - A PASS_BEGIN that fails on a payload read error was undefined: nothing said whether it
       opened, validated or counted its pass.
     - Medium
     - A failing PASS_BEGIN opens no pass, is neither validated nor counted and sends nothing
       down the pipeline. A pass already open is ended at it as at any command error.
     - ``top_err_in_pass`` (PASS_BEGIN inside a pass) and the read error cases of ``cmd``
   * - C3
     - With IDLE reading one inside a pass, software could move the command ring with a pass
       open, and the new ring's PASS_BEGIN would be a sequence error.
     - Medium
     - Base and size may be changed only with ENABLE zero, IDLE one and no pass open, and the
       quiesce order (STOP, IDLE, then ENABLE) is stated.
     - None needed
   * - C4
     - After a stop or a command error, the vertex source still holds the vertices of draws
       that never started, and after a reset alone the next stream's first draw would take
       them.
     - Medium
     - Before a reset of the block alone the vertex source drops the vertices of draws that
       have not started, or it is reset with the block.
     - ``top_stop_in_pass`` (reset alone after a stop inside a pass)
   * - C5
     - A list ring abandoned by a reset alone could never be reused under the reuse rule.
     - Low
     - A reset ends every pass, so any ring may be reused after it.
     - None needed
   * - C6
     - The IDLE sentence listed four conditions, but BUSY_FRONT can be set with all four true.
     - Low
     - IDLE reads one once every busy bit is zero.
     - None needed
   * - C7
     - The architecture and the register table gave different lists of what keeps the list
       writer busy, and a pass end inside the writer must count.
     - Low
     - One list, in the STATUS table, with tokens, the job push and the table sweep.
     - ``top_stop_in_pass``
   * - C8
     - Responses whose ID names no client became undefined, while the switch test still sends
       them.
     - Low
     - The rule stays undefined. The test plan says that the switch phase checks this design's
       drop within the room of its response queue, beyond the specification.
     - ``mem_switch``
   * - C9
     - "A packet of an invalid pass changes no state at all" is too broad, since its draws take
       vertices and its PASS_END closes it.
     - Low
     - It changes no draw state, counter or memory.
     - ``top_invalid_pass_state``

Held group review
-----------------

Groups that test neither depth nor stencil now pass the rasterizer's block gate and wait in the
scoreboard until their block is ready for their tile. The change was written into the
architecture first and reviewed from the documents alone, without the RTL, by a reviewer who had
no part in it. Where the documents did not say what the RTL does, they were corrected.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - G1
     - Tile N's own groups held on block 15 are released only when the registered report is
       high, which may be the clock after the hand-over to N + 2. If the held count were still
       subtracted then, N's store could read pair 7 before those groups commit.
     - High
     - The held count is cleared from the registered report, so in the clock after a hand-over
       it is already zero and the drain check counts the released groups. The architecture
       says so.
     - ``scoreboard`` (hand-overs with held groups in flight and in the clock after a rise),
       ``top_held_groups``
   * - G2
     - A held group at the head of the pick queue could block an older group of its location,
       or a released group could never be picked again.
     - High
     - Held groups are left out of the per-tag candidate vector and re-enter it when the report
       is seen, like a group whose last beat has come back. The architecture states it.
     - ``scoreboard``
   * - G3
     - The interface specification still said that the rasterizer stops at every group whose
       block is not ready, that retire waits only for ``retire_ready_i`` and that a block is
       drained when every group in it has committed.
     - Medium
     - The scoreboard section gains ``block_ready_i``, the held rule and the exception of
       ``block_busy_o``. The tile store and slot hand-off sections say which groups wait where.
     - None needed
   * - G4
     - ``block_busy_o`` depends on the current report, a path from the resolve unit's registers
       through the scoreboard into its busy registers in one clock.
     - Low
     - Kept, because the report is already a combinational output used at the gate and the
       path ends in a register. It is timed by whole-design synthesis, and the scoreboard's
       unit layout times its input from the port budget.
     - ``make synth``, ``make pnr PNR_TOP=dm_scoreboard``
   * - G5
     - The claim that such a group leaves the depth unit's state alone was not backed by the
       documents, and pending-late counts reset at a clear would underflow.
     - Medium
     - The architecture states that depth words and hierarchical Z are read and written only
       for groups that test depth or stencil, and that pending-late counts are per location and
       never reset by a clear.
     - ``top_held_groups`` (draws with and without depth tests and with discard in one tile)
   * - G6
     - The clock named in the issue rule was one clock late and the assertion was not named.
     - Low
     - The rule names the first clock in which the report is low and ``a_issue_after_fall``.
     - Assertion ``a_issue_after_fall`` in ``dm_scoreboard``
   * - G7
     - Held groups may take every free tag, so the stall can move inside the tile, and no tag
       budget is given.
     - Medium
     - The rates are measured beside the gaps. Remaining gaps above 16 come from tags taken by
       held groups of read-modify-write tiles and are listed as a known issue.
     - ``top_perf_small``
   * - G8
     - Wording: the drain sentence of the stream section contradicted the hand-over, one
       sentence was garbled and the drain figures differed without saying for which scene.
     - Low
     - Rewritten.
     - None needed

Late group review
-----------------

Groups that test depth or stencil now pass the rasterizer's block gate as well, and a group whose
block is not ready for its tile is tested late. The change was written into the architecture and
the interface specification first and reviewed from the documents alone by a reviewer who had no
part in it. Where the documents did not say what the RTL does, they were corrected.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - L1
     - A group of a draw that tests neither depth nor stencil in a block that is not ready. The
       new text said depth words are touched "only in early and late tests", which would allow
       such a group's early test to write the old tile's depth words.
     - High as written, not in the RTL
     - The architecture states that only groups whose draw tests depth or stencil read or write
       depth words and hierarchical Z, early or late. ``a_early_block_ready`` covers tested
       draws only.
     - Assertion ``a_early_block_ready`` in ``dm_tbr``, ``top_held_groups``
   * - L2
     - After a clear, a late group writes a sample and a later early group at it is checked by
       hierarchical Z. If late tests did not widen the range, the check could remove that group.
     - High as written, not in the RTL
     - The architecture states that a late test writes the range like an early one and that a
       range is used only once every quad word of the block has been written since the clear.
     - ``depth`` (groups that arrive late mixed with early ones and discard draws)
   * - L3
     - Late groups chain. Each keeps its locations pending for about a shader latency, so a tile
       with several depth-tested layers, or one that loads, may run mostly late, at two depth
       pipeline passes a group and without early removal.
     - Medium
     - Stated in the architecture. The rate tests with depth-tested draws measure the cost.
     - ``top_perf_raster_40``, ``top_load_gap``, ``top_held_groups``, ``top_perf_small``
   * - L4
     - The documents said the late test takes the place of a rasterized group, and a cover point
       says a group and a retired beat are admitted in one clock.
     - Low
     - The architecture says that a beat that needs the late test goes ahead of the rasterized
       group, and a beat that needs none enters beside it.
     - None needed
   * - L5
     - The pair hint used to be a steady level while the rasterizer stood still. It is now a
       pulse per group and its effect on the store's pick was not stated.
     - Low
     - The architecture says it is registered and used at the next pick only, as a hint. The
       gaps it leaves are measured.
     - ``top_perf_small``
   * - L6
     - The condition under which ``CNT_GROUPS`` is exact could be read two ways.
     - Low
     - Reworded: no draw has ``may_discard`` set and none tests depth or stencil.
     - ``top_held_groups``, the register checks of every top-level test
   * - L7
     - The group port carries no late bit, so for every depth-tested group the testbench can only
       accept the coverage of an early or of a late test, and a wrong early or late choice goes
       unseen there.
     - Medium
     - Kept. The stored depth, stencil and colour do not depend on the choice and are compared
       with the model. The weakness is listed in the known issues.
     - ``depth`` (the unit testbench sees the late bit), the top-level tests
   * - L8
     - The test plan still said that ``held_groups`` fails on a depth-tested group taken in a
       block that is not ready, that the depth scene of ``perf_small`` is not judged, and the
       ordering table named only discard draws.
     - Medium
     - The test plan, the testbench and the ordering table follow the new rule.
     - ``top_held_groups``, ``top_perf_small``
   * - L9
     - Wording: the retire rule of the stream section and the group field table.
     - Low
     - Rewritten.
     - None needed

List read-ahead review
----------------------

The tile fetcher's list reader now hands on the next tile's first list line ahead of the current
tile's last lines, behind a reserved hole in the record slots. The change was written into the
architecture and reviewed from the documents alone by a reviewer who had no part in it. Each
finding was then checked against the RTL, and the architecture now says what the RTL does. No
finding was a fault of the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - F1
     - A tile ends early while its hole is open (a failed record read, or a record pointer outside
       the ring among its last entries). If the remaining items then took no slots, the hole would
       never fill and the early items could never drain.
     - High as written, not in the RTL
     - Every item takes its slots, a bad record pointer as a slot marked not read and in error,
       and a tile is ended only at the output, which still drains its slots. The architecture says
       so.
     - ``tile_fetch`` (faults steered into a tile's last entries while the next tile went ahead,
       each counted as reached), ``top_err_memory``
   * - F2
     - Errors of the next tile's early items could end or flag the current tile, hide its pointer
       error report, or the current tile's drop could run into them.
     - Medium as written, not in the RTL
     - The hole ends with the current tile's end item, the output's drop is cleared by the next
       start, and reports are limited per tile by the item's own tile. The architecture says so.
     - ``tile_fetch`` (faults among the next tile's early items)
   * - F3
     - What a record slot holds, whether the tile end lies in the hole and how the hole is counted
       were not stated.
     - Medium
     - Stated: one item a slot, two for a homogeneous record, the hole is the remaining entries
       plus the end, and the reader goes ahead at most once per tile.
     - ``tile_fetch`` (homogeneous records in the hole, counted as reached)
   * - F4
     - A job whose last tile is empty might send no descriptor, and a reader that looked for the
       job's last tile could read ahead across the job's end.
     - Medium as written, not in the RTL
     - A job's last tile always reaches the fetcher, and the reader compares the job of the two
       lines. The architecture says so.
     - ``tile_fetch`` (a job whose last tile is empty followed by the next job, and the reverse)
   * - F5
     - Which errors stop the read-ahead was not defined.
     - Low
     - Listed: chunk read errors, lines outside the ring, lines after a bad next-chunk pointer and
       lines after an earlier error of the tile. Record and state errors do not stop it.
     - ``tile_fetch``
   * - F6
     - Whether pointer error reports come when found or in stream order was not stated.
     - Low
     - When found. The interface specification sets no order between tiles.
     - ``tile_fetch``
   * - F7
     - The fetcher's test plan named no read-ahead case and no reset with the hole open.
     - Low
     - ``tile_fetch`` gains a read-ahead phase with faults, empty last tiles of a job and a reset
       with the hole open, each counted as reached.
     - ``tile_fetch`` (seeds 1 to 10)
   * - F8
     - Tiles of one list line are left out, and a state record that misses the cache at a tile
       change is not read earlier.
     - Low
     - Kept. The one-line case is listed in the known issues. The gaps are measured.
     - ``top_perf_small`` (seeds 1 to 9)

Tile start ahead review
-----------------------

A tile may now start one tile ahead of its slot's hand-over, and a block is ready for a group only
when its report is high and the slot's last loaded tile is the group's own. The change was written
into the architecture first and reviewed from the documents alone, without the RTL, by a reviewer
who had no part in it. The reviewer found no fault in the mechanism and four in the documents, which
were then corrected. A top-level test then found a fault that the review had not (A9).

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - A1
     - The unit specifications still described a tile-issued flag, a hold by the block report
       alone and a rasterizer that waits for its own pulse. A model written from them loses the
       marker of an empty tile that started ahead, blends a group of a tile that started ahead
       into the owner's words, and tests it early against the owner's depth.
     - High as written
     - The rasterizer, scoreboard and resolve sections and the architecture state the start rule,
       the generations and the marker count.
     - ``raster``, ``scoreboard``, ``top_perf_small``
   * - A2
     - The loaded generation after reset was not given. Reset to zero, the first tile of a slot
       fails its own check, is handed on without its held groups and loses them to the next tile.
     - High as written
     - Every slot's loaded generation is one after reset, that of a tile before the first.
     - ``scoreboard`` (reset case), ``top_rand_init``, ``top_slot_reset``
   * - A3
     - One marker counter for both the generation and the hand-over would change the generation
       of a tile's later groups at the hand-over.
     - Medium as written
     - The scoreboard keeps a generation bit per slot that is never lowered and a separate marker
       count. The gate keeps only the generation bit.
     - ``scoreboard`` (two markers)
   * - A4
     - The empty last tile of a job reaches the fetcher. If it reached the rasterizer, its marker
       would flip a generation with no load pulse.
     - Medium as written, not in the RTL
     - The fetcher turns the empty descriptor into an item of its own that never leaves it. The
       architecture says so.
     - ``tile_fetch``, ``top_triangle``
   * - A5
     - The clocks between the pulse, the generation and the first group were not stated. A group
       that started ahead could pass the gate a clock earlier after the pulse than any group did
       before.
     - Low
     - The generation flips two clocks after the pulse, when the first group of a tile that
       waited for its pulse reaches the gate.
     - ``top_perf_small``, ``top_slot_clears``
   * - A6
     - What starts a tile and what ends a layout run were not defined.
     - Low
     - A tile starts when its first block or marker leaves the block queue. A run is the starts
       of one slot layout across passes and jobs, ended by another layout or by reset.
     - ``raster`` (directed layout changes)
   * - A7
     - The gate's pair hint is also sent for groups of a tile that started ahead.
     - Low
     - Kept. Such a group waits for the same blocks of its slot to be read out, so the hint
       names a pair that its tile needs.
     - None needed
   * - A8
     - The drain check now adds the held counts of two generations and picks the slot's
       generation per block.
     - Low
     - Timed in synthesis and in the scoreboard's layout.
     - ``make synth``, ``make pnr PNR_TOP=dm_scoreboard``
   * - A9
     - Found by ``top_slot_clears``, not by the review. A tile of one group starts ahead, and its
       group and marker are issued before its load pulse. The resolve unit hands the slot on a
       clock after preparing the tile, before the scoreboard's registered generation reaches the
       tile. The held group is never released in time, and the tile's store reads the block out
       without it.
     - High
     - The scoreboard reports a slot's oldest marker only once its registered generation is that
       of the marker's tile.
     - ``top_slot_clears``, ``scoreboard`` (marker report)
   * - A10
     - The reviewer's recount of the loop. In a layout of one slot a buffer a tile needs the load
       pulse of the tile two before it in its slot, which comes about 26 clocks after the marker
       of the tile before that. Three tiles in a row that rasterize in under 10 clocks together
       still leave a gap above 16. One short tile between long ones leaves none, and layouts of
       more slots need seven or more such tiles in a row.
     - Medium
     - None in this change. Closing it needs more than one tile ahead per slot and wider
       generations. Listed in the known issues.
     - ``top_perf_small`` (one short tile between dense ones)
