Dormouse-TBR verification plan
==============================

We check the block at three levels. Every unit has its own testbench, most of them driven and
judged by a C++ reference model through DPI. The whole block runs in a C++ harness around the
same reference model, which draws scenes end to end and compares lists, groups, registers and
memory images. Formal proofs at small sizes cover the two places where random simulation is
weakest, the scoreboard's per-location ordering and the memory switch's bounded wait. Line,
branch and cover-point coverage of the RTL is measured over all of these simulations.

Every test runs under the open simulator with ``--assert``, random initial state
(``--x-initial unique``, ``+verilator+rand+reset+2``) and a fixed list of seeds, so a failure is
reproduced by its test name and seed. The assertions written in the RTL (``DM_ASSERT`` and its
variants in ``rtl/common/dm_assert.svh``) are live in every simulation.

Testbench structure
-------------------

A unit testbench is a SystemVerilog top (``dv/units/<unit>/tb_*.sv``) that drives the unit's
ports with random legal traffic, back-pressure and gaps, and compares what comes out against a
model. Where the unit's job is arithmetic or geometry, the model is C++ behind DPI and shares
code with the reference model. Where the job is bookkeeping (FIFOs, the switch, the register
file, the scoreboard) the model is written in the testbench. Each unit declares its tests in
its ``test.mk`` (see ``dv/units/README``). A run passes when the simulator exits cleanly, a line
ends in ``PASS`` and no line holds ``FAIL`` or ``%Error``.

The top-level harness (``dv/tb``) instantiates ``dm_tbr`` with ``dm_tbr_sva`` bound to it. The
port checker holds the AXI, APB, vertex and group handshake rules and the reset behaviour. A
second bound checker, ``dm_slot_words_sva``, records the slot that last touched every depth and
colour word of both buffers and fails when a group touches a word that another slot's tile, not
yet freed, still holds. The C++ side models the two AXI slaves (150-cycle latency with jitter, so responses come out of
order, and random ready), the vertex source and the shader. The shader answers each group after
a random latency with its beats in random target order, and in some scenes holds groups back
and returns overlapping ones newest first. Some scenes give the memory a slow write path, in
which WREADY is low and no B response is offered for the first part of every period (for
example 2000 of every 4000 cycles). The slaves fail a test when an AR or AW ID is issued while
a transaction with that ID is still unanswered on either port. One binary holds every scene, and
``+test=NAME`` picks one.

The load scenes also record the resolve unit's traffic at the ports. Each load read (client 3)
and store write (client 4) is placed in its pass, tile and block pair by its address, with the
cycles of its address, its last data beat and its response. The group port gives each tile's
buffer and its first and last group. Their reach checks are built from these records alone,
so they look at nothing inside the block.

The order scenes work out, from the model's lists of each job and the decision tables of the
specification, which jobs load and store every line of every surface, in job order. The reads
and writes seen at the ports must match those counts line by line. Each must be requested after
the B response of the line's store by an earlier job, and a store after its own job's load of
the line has landed.

Reference model
---------------

The reference model (``dv/model``) is a C++ implementation of the specification, written
apart from the RTL. It decodes the command ring, assembles and sets up primitives, bins them,
writes the lists exactly as the memory format prescribes, rasterizes, runs depth, stencil,
blend and resolve per sample, and produces the final memory image. The harness feeds it the
same ring and vertices as the block and takes from it the expected lists per job, the groups
per triangle and block, the register values and the surfaces. The model has its own self-test
(``model_selftest``), which needs no RTL.

Invariants
----------

Three rules must hold whatever the traffic. The table gives where each is checked.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Invariant
     - Checked by
   * - Two triangles sharing an edge cover each sample exactly once.
     - ``raster`` pairs random triangles across a shared edge and fails on a sample covered
       by both. It compares every triangle's coverage with the model, so a sample that neither
       covers shows as a mismatch. The top-level harness fails any group that covers a sample a second
       time for one triangle, and compares each triangle's coverage per block with the model
       (``top_slivers`` puts shared edges on tile edges, through pixel centres and along
       one-subpixel slivers).
   * - Every tile a primitive covers lists it exactly once, in submission order.
     - ``binner`` checks every listed bin once, in walk order and inside the box, and every bin
       with a covered sample. ``list_writer`` compares the rings with its model at every job.
       ``tile_fetch`` and ``tile_sched`` compare the primitive stream with a reference walk of
       the lists. The top-level harness decodes the lists from memory at every partial render
       and at the end of each pass and compares them with the model.
   * - Each pixel's blends happen in submission order.
     - The scoreboard's order proofs (below), ``sva_scoreboard`` and ``scoreboard``, which
       fails any retire out of issue order at a quad location. ``depth`` and ``blend`` check
       the late tests and blends against the model in retire order. At the top level
       ``top_orders``, ``top_discard_order`` and every image comparison would show a blend out
       of order as a wrong pixel.

Unit tests
----------

``make test TESTS="name ..."`` runs a subset, and ``make test`` runs every declared test.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Test
     - Seeds
     - Checks
   * - ``cmd``
     - 1 to 6
     - Random packet streams in the ring behind a memory with random latency and out-of-order
       responses, one read in twenty answered 8000 cycles late, stops, disables, every command
       error in a valid pass, an invalid pass and outside a pass, draw state after an invalid
       pass, reset in traffic, parse rate at 150-cycle latency
   * - ``pa``
     - 1 2 3
     - Every topology and cull mode with NaN, Inf, w <= 0, guard-band edges and restarts
       against the model, dropped draws, reset in traffic, triangle rate
   * - ``pa_busy``
     - 1
     - The busy output against the work the unit holds, in sparse directed traffic
   * - ``setup``, ``setup_homog``
     - 1 2 3
     - Edge equations, tie bits, box, depth plane and record field by field against the model,
       screen-path and homogeneous triangles, rate
   * - ``binner``
     - 1 2 3
     - Listed bins against the model, walk order, coverage scans, rate
   * - ``list_writer``
     - 1 2 3 5 6 7 8 10
     - The seed picks a scenario (random, partial render, reset, errors). Rings against the
       model at every job
   * - ``list_writer_start``, ``list_writer_slow``
     - 1 2 3, 4
     - Passes right after each reset over alternating table areas, input taken from the first
       clock, and the same with slow write responses that run the writer out of write tags
   * - ``list_writer_pause``, ``list_writer_hold``
     - 1 2 3, 1 2
     - Beats held back before random packets and every pass end, where the writer must go idle
       with its pass open and resume it; every 400th write response held for 8000 cycles, with
       no write tag issued again while it is in flight
   * - ``list_writer_perf``
     - 4 9
     - Bytes per triangle on the bus against the write capacity of the two ports at 70%
       ready, 89.6 bytes per triangle at one triangle per two clocks
   * - ``tile_sched``
     - 1 2 3
     - Scheduler and fetcher behind a 150-cycle memory, tile commands, touched bits and
       primitive streams against a reference walk, gap between non-empty tiles
   * - ``tile_fetch``, ``tile_fetch_rate``
     - 1 2 3, 1
     - Primitive stream against a reference walk of random rings, errors, read-done order,
       reset, throughput. A read-ahead phase steers record, state and chunk line faults into a
       tile's last entries and the next tile's first, ends jobs on empty tiles and resets with a
       hole open, each case counted as reached
   * - ``raster``
     - 1 2 3
     - Coverage and groups against the model, shared edges, homogeneous records, reset, rate,
       and every tile start against the start rule, with pulses withheld, early and late, across
       changes of layout and resets
   * - ``interp``
     - 1 2 3
     - Depth exactly and barycentrics within the bound against a double-precision model,
       back-pressure, reset
   * - ``depth``
     - 1 2 3
     - Early and late tests, hierarchical Z, a tag pool, a shader with random delays and
       discards, against the model. A share of groups arrive with ``late`` set, as the block gate
       sends them, and must go late with every later group at their quads behind them
   * - ``scoreboard``
     - 1 2 3
     - Retire order per quad location, beats and data, tag errors, block counts, with random
       depth, shader, blend and resolve models, and groups held behind the previous tile of
       their slot (no retire before the block's report, the drain check with and without them,
       the old tile's store never waiting for them, all held tags taken at once)
   * - ``blend``, ``blend_word``
     - 1 2 3, 1
     - Retired beats into blend and the tile buffer against the model, and back-to-back
       blended beats to one word in each format, every write checked and the pass rate measured
   * - ``tile_buffer``
     - 1 2 3
     - Every port under random traffic against an array model with both clear value sets and
       block marks
   * - ``resolve``
     - 1 2 3
     - Jobs of tile commands against the model's memory, behind a 150-cycle memory at 70%
       ready. Half the tiles drain at once, so tiles take their buffer before the store of the
       previous tile has read it out, and the test fails if none does. The run stops at the
       first mismatch with the cycle, the check and, for memory, the surface, row and byte
   * - ``resolve_handoff``, ``resolve_handoff_load``
     - 1 2 3 4
     - Back-to-back tiles behind a slow write path, so each tile takes its buffer while the
       previous one is read out. The cleared scenes store every attachment, none, or one 1x
       target in 16x16 tiles. The loading scene loads every attachment, answers reads in 1 to 5
       clocks on odd passes, returns one load beat in 32 with SLVERR and resets passes with
       load lines waiting
   * - ``resolve_order``
     - 1 2 3 4
     - Passes of one, two, nine and twenty-four tiles in two or three jobs behind a write path
       400 cycles slower (1400 for one-line 16x16 tiles), with an untouched tile of the last job
       stored over the partial job's store of it, 4x and RGBA16F passes and a reset in a
       nine-tile pass. Every scene of the resolve testbench fails if a line is read while a
       write of the same tile of its surface is unanswered, or written while an earlier write of
       it is. The order scenes fail unless some load goes within 64 clocks of its tile's last
       store response, every resumed nine-tile job reads while the job before still has writes
       in flight, and the order table is full at some point
   * - ``resolve_half``, ``resolve_rate``
     - 1 2 3, 1
     - RGBA16F pixel resolve against host arithmetic, and load and store rates in steady
       state over back-to-back tiles (tiles 1 to 3 of four), which must reach 32 B/clk
   * - ``mem_switch``
     - 1 to 6
     - Five random clients and two AXI slaves, every transaction and response, errors,
       bandwidth shares, bounded wait, reset in traffic
   * - ``ms_busy``
     - 1 2
     - The busy output against the work the switch holds, in sparse directed traffic
   * - ``regs``
     - 1 2 3
     - Random APB traffic and status events against a model of the register map
   * - ``regs_header``
     - 1
     - The register header compiles, and its offsets, fields, access, reset values, interrupt
       causes, counter indices and error-code names match the register tables of the
       specification. Any difference or unreadable line fails
   * - ``common_fifo``, ``common_skid``, ``common_ram``, ``common_misc``, ``common_fp32``
     - 1 2 (``common_fp32`` 1)
     - FIFOs, skid buffer, RAM wrappers (flop and macro builds), arbiter and reset
       synchronizer, FP32 adder, multiplier and reciprocal (the reciprocal over every
       significand)

Top-level tests
---------------

Each top-level test is ``top_NAME`` and runs scene ``NAME`` in the harness. As the scene asks,
the harness matches every group on the group port against the model's group stream, in order
(tile buffer, block, quad slots, coverage, draw, facing, targets, depth and barycentrics), so a
lost, extra or reordered group is reported where it appears. Groups that an early test may
remove are skipped freely, while a group that reaches the shader either way must appear. It
also checks the lists in memory, the registers and interrupts, and the final image and resolved
surfaces against the model. Every write strobe is checked as well: stores may touch only the
surfaces of valid passes, and list writes only their rings.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Tests
     - Scenes
   * - ``triangle``, ``quad``, ``mesh``, ``strips``, ``draws``, ``orders``, ``hd``, ``uhd``
     - Scenes end to end at one sample per pixel, from one triangle to closed meshes, strips
       and fans with restarts, several draws and state changes, every bin order, and full
       1920x1080 and 3840x2160 areas loaded rather than cleared
   * - ``slivers``, ``discard_order``, ``blend_order``, ``w_zero``, ``behind_eye``, ``msaa``
     - Shared edges on tile edges and pixel centres, overlapping groups returned out of order
       with discards, overlapping blended triangles whose groups return youngest first, w = 0
       and vertices behind the eye, 4x MSAA
   * - ``ring_exhausted``, ``ring_exhausted_msaa``
     - Partial renders when the list ring runs out mid-pass, at one and four samples
   * - ``err_opcode``, ``err_length``, ``err_sequence``, ``err_config``, ``err_nan``,
       ``err_memory``, ``err_tag``
     - Each error report, its register and interrupt, and the halt that follows
   * - ``stop_in_pass``, ``err_in_pass``, ``invalid_pass_state``
     - ``CTRL.STOP`` after a draw of an open pass, where ``STATUS.IDLE`` must rise within 2000
       cycles of the last vertex, followed by the rest of the pass or by a reset of the block
       alone and a whole frame. An unknown opcode, a wrong length, a ``PASS_BEGIN`` and a ring
       read error inside a pass, each ending the pass with its draws rendered and the block
       idle. A valid pass without a ``DRAW_STATE`` after a dropped pass whose ``DRAW_STATE``
       differs in every field, once with front faces culled
   * - ``store_tag_held``, ``read_tag_held``
     - One response held back 8000 cycles while every other write is answered 10 cycles after
       its last beat: the first store write and the first list write of 128x96 passes of
       cleared and stored tiles, and a tile load read and a tile fetch read. Each fails unless
       more lines than a client has tags follow the held one
   * - ``depth_extremes``
     - Depth planes at both limits of the interpolator's fixed-point frame and of the depth
       test's range (slopes from the smallest normal to past saturation, infinite and NaN
       slopes, flushed slopes, ``z_ref`` at zero, one and beyond with clamping on and off, FP32
       rounding ties), anchored at each sample parity at 1x and 4x, drawn once with every depth
       written and once against stored depth one step below, equal to and above the model's
       value under six compare functions, and wedges from the guard band's corners to the far
       corner of 4096x2048 and 2048x4096 targets. One-ulp changes to the model's depth make
       every scene fail
   * - ``registers``
     - The register map through the APB port with every offset, field mask and reset value
       taken from the register header, every unmapped dword up to the counters, unaligned
       accesses and writes to every read-only register
   * - ``reset_together``, ``reset_quiesce``, ``reset_random``, ``rand_init``,
       ``backpressure``, ``reorder``
     - Reset in traffic both ways the interface specification allows and at a random time,
       random initial state with random visible, blended and depth-tested scenes, back-pressure
       on every output, and the shader returning youngest first
   * - ``tile_targets``, ``handoff``
     - Every tile size at 1x and 4x with loads, clears and two to four targets, and the next
       tile of a buffer drawing, loading or clearing into block 0 while the previous tile's
       block-0 groups are held at the shader
   * - ``held_groups``
     - Small triangles in 32x32 tiles and deep 32x16 tiles (one slot a buffer), so that the first
       groups of tile N+2 reach blocks that tile N has not drained. The scenes are one RGBA8
       layer in two passes drawn opaque, blended and write-masked, two to four targets, 4x with
       up to four layers, deep 4x with five to eight layers, two loaded RGBA16F targets, draws
       that may discard, and untested draws mixed with depth-tested draws and a stencil draw
       over a depth surface. The last one runs again with colour and depth loaded and the
       shader ready 30% of clocks, and the one-layer scene again with the shader returning
       youngest first. The scenes of several targets, 4x and loads run at a mean shader latency
       of 1000, so that the groups in flight and not the stores pace their tiles. Each scene
       counts the groups of tile N+2 taken at the group port in a block while the shader still
       has groups of tile N of the same buffer there, and fails when there are none. A group
       that tests depth or stencil and is taken there, or into a block whose load lines have not
       all landed, must show the model's late coverage, and the test fails if it shows an early
       coverage that differs from it. It also fails unless the loaded scene takes untested
       groups into blocks before their load has landed, and the depth scenes mix tested groups
       into tiles with such groups and show at least one tested group late in a block that was
       not ready
   * - ``perf_front_bins``, ``perf_front_mesh``, ``perf_front_scattered``
     - Front-end rate at AXI 150 cycles and 70% ready, with list bytes per triangle: triangles
       on up to four bins over 256x256 and a 1920x1080 mesh of 10-pixel cells, each judged
       against 0.5 triangles per clock, and scattered triangles on 1920x1080 (printed). Each
       renders its scene to the end and judges the barycentric bound over every pixel
   * - ``perf_raster_40``, ``perf_raster_120``
     - Raster rate and tile gap on four opaque full-screen layers at shader latency 40 (rate
       judged against 14.4 pixels per clock) and 120 (rate printed), both gaps judged against
       16 cycles
   * - ``perf_small``
     - Small triangles at shader latency 40, each scene judged against 0.5 triangles per clock
       and every gap between non-empty tiles against 16 cycles. The gap counts the idle clocks
       at the group port and leaves out clocks that start with every tag in flight. The scenes
       are 2400 one-pixel triangles over 128x128, and 1200 triangles over 128x64, each inside
       one 8x8 block, with memory at 150 cycles and ready high, drawn opaque, blended (source
       alpha, one minus source alpha), with write mask 0x7 and with a random blend state. The
       block scene is drawn again with every triangle depth tested (``CMP_LESS``, depth
       written, the depth surface cleared to the far plane and discarded), once opaque and once
       blended with random factors and write mask, then with the depth stored, with stencil
       counted (``SOP_INCR_WRAP``, ``CMP_ALWAYS``) and no depth test, and depth tested over
       256x64 in a deep 4x layout of 32x16 tiles with an RGBA8 and two RGBA16F targets. The
       rate of the deep scene is printed only, because the rate target is set for one colour
       target. Three more scenes put dense and sparse tiles in turn over 256x128 in walk order,
       with colour neither loaded nor stored, as 32x32 tiles of 100 to 160 and 1 to 15 block
       triangles, the same depth tested, and 16x16 tiles with one dense tile in eight and 1 to 3
       triangles in the others. Their gaps are judged as above and their rates printed, and each
       fails unless every triangle gives one group in a pass of one job, the depth-tested scene
       also unless some group is taken into a block that the previous tile of its slot still
       holds at the shader
   * - ``load_gap``
     - The tile gap of the ``perf_raster_40`` scene with every 32x32 tile loading colour and
       depth, and colour alone, each at shader latencies 40 and 120, and every one of the four
       judged against 16 cycles. The raster rate of both scenes at shader latency 40 is judged
       against 14.4 pixels per clock. It prints the maximum and mean gap of each, the bytes per tile
       against what the ports and the resolve unit can move, and each tile's wait, load and
       landing times. The layers write neither alpha nor depth, so the stored surfaces are
       compared with the model and with memory as it was before the pass
   * - ``load_gap_resume``
     - Twelve opaque full-screen layers over 256x256 loading colour and depth in 32x32 tiles,
       with a ring that holds four layers, so the pass renders in three jobs (AXI at 150 cycles
       and 70% ready, shader latency 40). The gap from each job's last group to the next job's
       first group is judged against 16 cycles. It fails unless the model renders at least
       three jobs, the group port resumes once per job boundary at the model's first and last
       tiles, the resumed tile loads 64 colour and 64 depth lines, the tile before stores 128
       lines, and every tile of every job loads
   * - ``load_gap_small``
     - Three opaque layers over 256x256 in 16x16 tiles loading one RGBA8 target at shader
       latency 40, with memory at 190 and at 150 cycles, each gap judged against 16 cycles. It
       fails unless all 256 tiles load their 16 lines and have groups
   * - ``load_ahead``
     - The ``load_gap`` scene loading colour and depth behind a memory at 190 cycles and 70%
       ready. It fails unless some tile reads a load line before the last store request of the
       previous tile of its buffer, and prints how many read before that tile's last group
   * - ``load_slow_write``
     - The same scene behind a slow write path (W and B stalled for 1500 to 2500 of every 4000
       cycles). A load line is counted as waiting from its last R beat until the last W beat of
       its block pair's store in the buffer's previous tile. This counts high by the lines
       the store has read out but not yet written, so it only approximates the load line RAM's
       contents. The test fails unless 192 lines, the RAM's size, wait at one time
   * - ``load_job_boundary``
     - Two loaded passes on one set of surfaces behind a slow write path, with partial renders
       in the first, so every job loads what the job before it stored. The second pass has a
       ring of the usual size, so its job can be queued while the first pass still stores.
       Every load of a line that was
       stored before must be requested after the B response of that store and of every store
       issued before it. This is stricter than the ordering table of the interface, which asks
       only for the line's own store, and the resolve unit meets it because its order table
       retires stores oldest first. It fails unless some line is loaded after a store. Note that a store of the earlier job issued after the line's
       own store is not checked, because the ports do not tell which job it belongs to
   * - ``load_sizes``
     - Four loaded passes of 128x64 in 32x32, 32x16 and 16x16 tiles (the two smaller ones in
       random order) and 32x32 again, with a second target in the smaller tiles. It fails
       unless a loaded tile follows a larger tile in its buffer and another a smaller one
   * - ``reset_load``
     - Reset together in the loaded ``load_gap`` scene, once with load reads in flight and once
       with load lines landed behind a stalled store, each followed by a whole loaded frame
       checked against the model and against memory before it
   * - ``order_resume_small``
     - A one-tile and a two-tile pass, each rendered in three jobs of blended, depth-tested
       layers, with memory at 190 cycles and 70% ready. It fails unless each pass has a resumed
       load that follows a store of its line whose B response came after the resumed job's
       first header line had landed
   * - ``order_untouched``
     - A 128x64 serpentine pass in three jobs whose second job also draws into tiles the first
       did not, so those tiles are stored without a load, followed by a 32x16 Morton pass that
       clears and stores the same surfaces without loading them. It fails unless the resumed
       jobs store lines no earlier job stored and the second pass stores lines while the first
       pass's store of them is in flight
   * - ``order_pass_sizes``
     - A 32x32 serpentine pass drawing mostly into its last bins, then a 16x16 row-major pass
       that loads those bins. It fails unless the second pass loads a line while the first
       pass's store of it is in flight
   * - ``order_resume_msaa``
     - A 4x pass in two jobs, the second drawing in one tile column, so the other touched tiles
       are resolved by streaming, followed by a 1x 16x16 pass loading the resolved target behind
       a slow write path, with an RGBA8 and then an RGBA16F target. It fails unless streamed
       reads and next-pass loads meet stores in flight
   * - ``order_small_tiles``
     - A 512x1 pass of 16x16 tiles of one line each, in three jobs. Writes stall from the header
       read of each resumed job, reopen briefly and stall again. It fails unless 24 tiles, as many
       as the order table has entries, have writes in flight at one time, and unless a resumed
       job loads a line whose store was still in flight when its headers landed
   * - ``slot_layers``
     - 32x16 and 16x16 passes of one to eight layers at 1x and 4x with colour and depth, loads
       and clears mixed, reaching one, two and four slots a buffer. It fails unless every tile
       size, sample count and layer count of the plan is reached and every tile loads
   * - ``slot_clears``
     - Six back-to-back 16x16 passes of one slot layout with new colour, depth and stencil clear
       values each and sparse tiles. It fails unless the layouts match, the clears differ and
       enough tiles are empty or sparse
   * - ``slot_layouts``
     - Eight passes that change tile size and layer count in both directions with sparse last
       tiles, with the gap at each change printed. It fails unless changes to fewer slots, to
       more slots and of tile size are each reached twice
   * - ``slot_resume``
     - Partial renders of 16x16 passes that load colour and depth, at 1x and 4x. It fails unless
       a resumed job loads lines after their store was acknowledged
   * - ``slot_reset``
     - A reset with the AXI fabric, shader and vertex source while six or seven 16x16 tiles are
       open at the ports and groups are at the shader, then a full frame with an APB and vertex
       access in the first cycle after reset
   * - ``slot_two_layer``
     - Two cleared opaque layers in 32x32 tiles at shader latency 40, every gap judged against 16
       cycles and the raster rate printed
   * - ``slot_store_bound``
     - One small triangle per 32x32 tile over 1920x1080, and one cleared layer over 256x256, with
       their gaps and the store-bound arithmetic printed. It fails only on a model mismatch or
       when the tile count at the ports differs from the model's
   * - ``long_random``, ``long_backpressure``, ``long_reorder``
     - Long random runs, declared only with ``LONG=yes``

Gate level
----------

``make gate-reset`` runs the whole design's netlist from unknown state through reset in four
states and checks that every valid, ready, interrupt and handshake output is known.
``make gate-triangle`` runs the top-level harness with scene ``triangle`` on the same netlist,
built in four parts on plain cell models and joined in C++ (see ``tools/README.rst``).
``make gate-cells`` compares every plain cell model with the kit's model in four states, and
``make gate-split-check`` compares the joined parts of the binner's netlist with one build of the
whole of it. These targets run outside CI.

Extra seeds
-----------

Beyond CI's seeds, the random top-level scenes were run on 24 to 50 further seeds each, the
other scenes on 5 to 20, and most unit tests on 14, about 790 runs in all (``NAME_SEEDS='...'``
on the make command line). No run showed data corruption or a hang. The failures were one
harness fault (the group matcher's window, now fixed) and reach checks of unit testbenches that
leave their case to chance, which are listed in ``dv/known_issues.txt``.

On the RAM wrappers that write by index (commit b6c1789), ``top_long_random`` seed 11 ran its
twelve scenes to the end in 4.79 million cycles (at most 843,787 in one scene, within the
harness's limit of 3,000,000 cycles a scene) and matched the model. A further 89 runs all passed: seeds
100 to 104 of the random and corner scenes, seeds 1 to 6 of ``uhd`` and
``ring_exhausted_msaa``, and seeds 31 and 32 of ``long_reorder``. Seeds 12 and 13 of
``long_random`` and the ``long_backpressure`` seeds were not run on it.

On the RTL of commit 7bdc84a, which has the stop, command error, invalid-pass, store tag and
blend changes but not the later timing restructures, 353 runs on seeds that CI does not use
passed: seeds 3 to 40 of ``stop_in_pass``, ``err_in_pass``, ``invalid_pass_state``,
``store_tag_held``, ``read_tag_held``, ``blend_order`` and ``discard_order``, seeds 3 to 20 of
``backpressure``, ``reorder``, ``reset_random`` and ``rand_init``, and seeds 3 to 6 of
``tile_targets``, ``handoff``, ``load_ahead``, ``err_memory`` and ``msaa``. Across the 76 stops,
``STATUS.IDLE`` rose 6 to 82 cycles after the later of the stop and the last vertex. While a
store write was held, at most 254 later store writes were answered, or 255 where the answered
tag 0 went out on the other port in the held write's clock. ``top_long_random`` seed 14 ran its
twelve scenes in 5.40 million cycles (at most 1,976,075 in one scene) and matched the model in
3181 s.

The ``cmd``, ``depth`` and ``mem_switch`` testbenches steer part of every run at the case that
their reach check asks for, and seeds 1 to 20 of each pass (``make test`` with ``NAME_SEEDS``
set). In ``cmd`` the second half of the random rounds forces a pass for every configuration
error code that has not come up yet. The hierarchical Z scene of ``depth`` ends with a block
that occluders cover whole in a new tile, followed by groups behind them. The first occluder and
the first group behind wait until the unit has drained, so no write of the old tile widens the
block's range and the occluders are in it.

The phase of ``mem_switch`` with stray responses sends R and B responses whose IDs name no
client of their kind, with random response codes, while reads and writes sit at their limits.
The specification leaves the outcome of such a response undefined, so the phase checks this
design beyond it: a stray response reaches no client, reports no error and retires nothing,
every port still reaches exactly 80 reads and 80 writes in flight, and every transaction
completes. A stray beat holds a place in its port's response queue until the router drops it,
so this holds only within the room of that queue, and the switch's assertions on the R and B
queues check in every run that the room was there. The phase opens with lines of port 0 only
and then of port 1 only, because a port takes the last reads of its limit only from matches in
consecutive cycles, which lines that alternate between the ports never give.

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Reached by
   * - Edge through sample centres, on a tile edge, zero-area and one-subpixel slivers
     - ``raster``, ``top_slivers`` (fails unless the pair on x = 32 covers tile columns 0 and 1)
   * - A screen-spanning triangle with one vertex behind the eye
     - ``setup_homog``, ``top_behind_eye`` (fails unless the triangle takes the homogeneous path
       and covers all 64 tiles)
   * - A vertex with w exactly zero, w < 0, triangles spanning the guard band
     - ``pa``, ``setup_homog``, ``interp``, ``top_w_zero`` (fails unless that triangle takes the
       homogeneous path and covers samples)
   * - NaN and Inf in positions
     - ``pa``, ``top_err_nan``
   * - List ring exhausted mid-pass, partial render and resume
     - ``list_writer``, ``top_ring_exhausted``, ``top_ring_exhausted_msaa``
   * - Every tag and holding slot in use, groups returned out of order, stray returns
     - ``scoreboard``, ``sva_scoreboard``, the scoreboard proofs
   * - Two groups at one pixel returned in reverse order, the older discarded
     - ``scoreboard``, ``top_discard_order``
   * - A client with no share of the schedule, every client saturating
     - ``mem_switch``, the switch proof
   * - Next tile of a buffer reaching a block before the previous tile's store has read it
     - ``resolve``, ``top_handoff``
   * - Groups without depth or stencil tests issued into a block that the previous tile of
       their slot still holds, released when it is read out
     - ``scoreboard``, ``top_held_groups``, ``top_perf_small``
   * - Loaded colour and depth that come back wrong
     - ``top_load_gap``, ``top_tile_targets``, every ``top_load_*`` test
   * - A tile's load read while the buffer's previous tile is still stored
     - ``top_load_ahead`` (fails unless a tile reads a load line before that tile's last store
       request)
   * - The load line RAM full behind a stalled store
     - ``top_load_slow_write`` (fails unless 192 landed lines wait on the store's writes at one
       time)
   * - A job loading lines that the job before it stored
     - ``top_load_job_boundary`` (fails unless a line is loaded after its store, and on any load
       requested before the B response of a store issued before the line's own)
   * - A job or pass loading or rewriting lines whose store is in flight
     - every ``top_order_*`` test (fails on any line read or written out of job order, and
       unless its case is reached)
   * - Tile sizes changing in one buffer with loads
     - ``top_load_sizes`` (fails unless a loaded tile follows a larger and another a smaller
       tile in its buffer)
   * - Reset while tiles load
     - ``top_reset_load`` (fails unless load reads are in flight, or lines have landed behind
       the stalled store, at the reset)
   * - Reset in traffic, random power-up contents of tables and RAMs
     - ``cmd``, ``pa``, ``list_writer``, ``mem_switch``, ``top_reset_together``,
       ``top_reset_quiesce``, ``top_rand_init``

Formal proofs
-------------

``make formal`` runs every task of every ``dv/formal/*/*.sby`` and the simulations that run the
same properties as concurrent assertions, three tasks at a time (``FORMAL_JOBS``). A task
passes only when the tool reports a pass, and a time-out (``FORMAL_TIMEOUT``, 1800 seconds) or
an undecided result fails. The proofs use small sizes set by parameters of the
units, which exist for this purpose only. A proof by k-induction holds for every depth.

.. list-table::
   :header-rows: 1
   :widths: 22 38 22 18

   * - Task
     - Property
     - Size
     - Scope
   * - ``scoreboard.sby order``
     - A group waits exactly while an older group in flight shares one of its quad locations
     - 4 tags, 2 blocks per tile
     - every depth (k-induction, 2 steps)
   * - ``scoreboard.sby order_cover``
     - A group issued behind two older groups at its locations (step 4)
     - as ``order``
     - traces within depth 12
   * - ``scoreboard.sby freelist``
     - No index is handed out while in use, and one given back is offered within a clock
     - 4 indices
     - every depth (PDR)
   * - ``scoreboard.sby freelist_cover``
     - Every index handed out (step 7), two given back while one is taken
     - as ``freelist``
     - traces within depth 12
   * - ``scoreboard.sby retire``
     - Tags, reservations, returns, retire beats and data, retire order per location, wait of
       an eligible group
     - 4 tags, 4 holding slots, 2 blocks per tile
     - bounded, depth 15
   * - ``scoreboard.sby cover``
     - Every tag taken, slots exhausted, a group issued behind two, a tag error, a retire
       behind a waiting group (step 13)
     - as ``retire``
     - traces within depth 24
   * - ``ms_sched.sby reads``, ``writes``
     - Bounded wait of the matcher, with its rank and pipeline invariants
     - 16 slots, 3 read or 2 write clients
     - every depth (k-induction, 2 steps)
   * - ``ms_sched.sby reads_small``, ``writes_small``
     - As above
     - 4 slots
     - every depth (k-induction, 2 steps)

The scoreboard's ordering is proved in parts. The order tables are proved on their own for
every depth: a group waits exactly while an older group in flight shares one of its quad
locations. Its harness drives the pick, which becomes the next clock's release as in the
scoreboard, and the induction's lemmas include that the release's locations, read a clock
ahead, match the tables. The free list is proved on its own: no index is handed out twice, and an index
given back is offered again. The whole scoreboard is then checked to a bounded depth with
every input free, which covers tags, reservations, returns, retire beats and data, and retire
order per location. The depth is long enough for two groups at one location to be issued,
returned and retired one after the other, and the cover task shows such traces.

Note that the bounded task cannot break the wait bound of an eligible group. At four tags the
bound is 18 ready cycles, which does not fit in 15 steps after reset, so that property is
checked only in simulation (``sva_scoreboard``, at 514 cycles for 128 tags).

The switch's proof is the matcher's bounded wait. A client with a share of the slot table and
an untaken line for a port with room is matched within 2 x (16 - share) + (clients with a
share) cycles, where share is the number of slots the client owns. The rank that each waiting
cycle lowers is asserted as well, so the induction closes in two steps.

The scoreboard's properties also run as concurrent assertions in simulation at the package
sizes. ``sva_scoreboard`` (seeds 1 2 3) drives ``dm_scoreboard`` with random legal traffic and
stray returns and connects the scoreboard, order-table and free-list checkers of the proofs to
it. The switch's bound is also the RTL's own concurrent ``a_bounded_wait``, which is live in
``mem_switch``, in every top-level test and in ``sva_ms_sched`` (seeds 1 to 6). That test runs
the switch's proof harness at full size with a random slot table per seed, in which one client
may own no slot, and random traffic and port room. The harness's own checks are immediate
assertions in clocked blocks.

Each of these simulations also runs in the team's four-state simulator as ``NAME_fourstate``,
with the same sources and seeds, because Verilator does not check some sequence operators and
starts from two-state values. To show that these runs can fail, a one-line fault was applied to
a copy of the RTL. With the switch's grant pointer stopping on the granted slot, every seed of
``sva_ms_sched_fourstate`` fails on ``a_bounded_wait`` and on the harness's wait and rank checks.
With a same-clock release ignored in the order table, every seed of
``sva_scoreboard_fourstate`` fails on ``a_waiting_exact`` and ``a_wait_bounded``. The Verilator
runs fail on the same faults. The four-state runs found that the scoreboard's pick queue ready
read the unwritten head of an empty queue, which is fixed.

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults drawn at random across the units. ``make
mutants`` applies each row of an active unit to a copy of the RTL and runs the row's test,
which must fail. A row's seeds run one after another and the run stops at the first that
fails. Rows judged equivalent are proved so instead of being run. ``dv/mutants/README`` gives
the format and the waived rows.

Three rows are proved equivalent, each by a SymbiYosys job on a miter that holds the clean unit
and the mutated copy side by side (``dv/mutants/proofs/<id>.sby``). The miter asserts that every
output matches, its prove task runs to every depth, and a cover task must reach a state in which
both units are out of reset and working, so the proof cannot pass on an empty state space. M007
and M020 first prove a lemma on the clean unit with every input free (3-step induction for M007,
PDR on the whole list writer for M020), and the miter assumes it. M021 is proved on the fetcher's
state stage alone at two cache lines and four slots, with memory responses limited to
outstanding requests as the memory interface requires. ``make mutants`` runs the jobs, and a row
passes only when every task of its job passes. Registers and RAM words without a reset start at
zero in both copies of a miter, so these proofs cover that power-up state and not every one (a
line of the known-issues list).

Coverage
--------

``make coverage`` builds every declared simulation again with line and user coverage, runs its
seeds, merges the data of the passing runs and checks the RTL under ``rtl/``. CI saves the
second build: it runs ``make test COVERAGE=yes``, which turns the counters on in the test builds
themselves, and then ``make coverage-report``, which makes the same checks on that data. Lines and
branches must each reach 90% over the whole RTL. A run of a test listed in
``dv/known_issues.txt`` that fails is left out, and any other failed run fails the target.
Exclusions are listed in ``dv/coverage/exclusions.txt``, each with its reason. The target also
fails when a file of a unit list is never simulated, when a cover point of the RTL is missing
from the list below, or when a listed cover point is never reached.

Each seed writes its own data file. A test with its own C++ main must write the coverage data
before it exits (``contextp->coveragep()->write()`` when ``VM_COVERAGE`` is set), because a
passing run without data fails the target. Files of only instances and assignments have nothing
the simulator counts and are not required to appear in the data.

The cover points of the RTL are these.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Reached when
   * - ``dm_cmd_fetch.c_all_slots_used``
     - Every read slot of the ring fetcher in use
   * - ``dm_cmd_fetch.c_partial_line``
     - A read that ends at the write pointer inside a line
   * - ``dm_cmd_parse.c_long_nop``
     - A NOP packet longer than a pass packet
   * - ``dm_cmd_parse.c_error_ends_pass``
     - A command error inside a pass, which ends the pass with a PASS_END of the parser's own
   * - ``dm_cmd_pass.c_drop_draw``
     - A draw inside an invalid pass, sent to assembly to be dropped
   * - ``dm_cmd_pass.c_pass_rejected``
     - A pass refused by configuration checks
   * - ``dm_pa.c_drop_beat``
     - A vertex beat taken while its draw is dropped
   * - ``dm_pa.c_single_lane``
     - A vertex beat with one lane valid
   * - ``dm_pa_assemble.c_two_triangles``
     - Two triangles made from one vertex beat
   * - ``dm_pa_assemble.c_restart``
     - A restart index taken in lane 0
   * - ``dm_pa_classify.c_homogeneous_out``
     - A triangle sent down the homogeneous path
   * - ``dm_setup.c_homogeneous_out``
     - A homogeneous triangle leaving setup
   * - ``dm_setup.c_empty_box``
     - A triangle whose bounding box is empty
   * - ``dm_setup.c_stall``
     - Setup output held by back-pressure
   * - ``dm_binner.c_skipped_step``
     - A step of the bin walk that hits no bin, with more to come
   * - ``dm_binner.c_close_on_empty_step``
     - The last step of a walk that hits no bin
   * - ``dm_list_writer.c_partial_push``
     - A job pushed by a partial render
   * - ``dm_list_writer.c_idle_in_pass``
     - The writer not busy with a pass open and combining lines open, as at a stop inside a pass
   * - ``dm_lw_combine.c_link_merged``
     - A chunk link merged into an open line
   * - ``dm_lw_combine.c_link_direct``
     - A chunk link written on its own
   * - ``dm_lw_combine.c_full_line``
     - A full line of entries merged
   * - ``dm_lw_dump.c_tail_line``
     - A partly filled last line of the header dump
   * - ``dm_lw_hits.c_partial``
     - An allocation failure with other primitives in the job, so a partial render
   * - ``dm_lw_hits.c_ring_error``
     - An allocation failure with no other primitive in the job, so a ring error
   * - ``dm_lw_hits.c_forward_s4``
     - A tail entry forwarded between neighbouring pipeline stages
   * - ``dm_lw_hits.c_forward_w2``
     - A tail entry read in the clock its delayed table write lands, and so forwarded from that
       write
   * - ``dm_lw_issue.c_replay``
     - A partial render that replays more than one buffered beat
   * - ``dm_lw_out.c_tag_stall``
     - A write held for lack of a memory tag
   * - ``dm_lw_records.c_homog``
     - The second record line of a homogeneous triangle
   * - ``dm_lw_records.c_state``
     - A state record line
   * - ``dm_lw_table.c_read_group_change``
     - Tail table reads in two different macro groups in consecutive clocks
   * - ``dm_resolve_order.c_tile_wait``
     - A load or store of a continuing job held back by the previous job's entry for its tile
   * - ``dm_resolve_order.c_pass_wait``
     - A load or store of a pass's first job held back by an entry of the job before
   * - ``dm_resolve_order.c_full``
     - The order table full, so no command is taken
   * - ``dm_tile_sched.c_render_one_slot``
     - A render handed a slot in a layout of one slot a buffer (``tile_sched``)
   * - ``dm_tile_sched.c_render_two_slots``
     - A render handed a slot in a layout of two slots a buffer (``tile_sched``)
   * - ``dm_tile_sched.c_render_four_slots``
     - A render handed a slot in a layout of four slots a buffer (``tile_sched``)
   * - ``dm_tile_sched.c_layout_change``
     - A render handed a slot in another layout than the previous render's (``tile_sched``)
   * - ``dm_raster.c_prim_fifo_deep``
     - More than eight primitives queued in the rasterizer
   * - ``dm_raster.c_tile_ahead``
     - A tile started ahead of its own ``tile_loaded`` pulse (``raster``)
   * - ``dm_depth.c_group_with_beat``
     - A rasterized group and a retired beat admitted in one clock
   * - ``dm_tbr.c_group_passes_unready``
     - A group passing the gate while its block of the buffer is not ready for its tile
       (``top_held_groups``, ``top_perf_small``)
   * - ``dm_tbr.c_depth_group_goes_late``
     - A group that tests depth or stencil passing the gate while its block is not ready, and so
       sent on late (``top_held_groups``, ``top_perf_small``)
   * - ``dm_scoreboard.c_group_held``
     - A group issued into a block that the registered ready report and slot generation do not
       find ready for it, and so held
       (``scoreboard``, ``top_held_groups``)
   * - ``dm_scoreboard.c_group_released``
     - A held group released once its block is ready for it (``scoreboard``, ``top_held_groups``)
   * - ``dm_scoreboard.c_two_markers``
     - Two markers of slot 0 counted, the owner's and that of a tile that started ahead
       (``scoreboard``, ``top_perf_small``)
   * - ``dm_tbr.c_buffer_two_tiles``
     - A tile reported loaded while another slot of its buffer holds a loaded tile whose marker
       has not reached the scoreboard (``top_load_gap_small``)
   * - ``dm_regs.c_slverr``
     - An APB access answered with an error
   * - ``dm_regs.c_w1c_with_set``
     - An interrupt cleared in the cycle it is set again
   * - ``dm_fifo.c_full``
     - A flop FIFO full
   * - ``dm_fifo.c_push_pop``
     - A flop FIFO pushed and popped in one clock
   * - ``dm_fifo_ram.c_full``
     - A RAM FIFO full
   * - ``dm_fifo_ram.c_stream``
     - A RAM FIFO streaming through its RAM
   * - ``dm_skid.c_skid_used``
     - A skid buffer drained while taking a new beat

Status
------

The figures below are from one run of ``.ci/run`` on a clean clone of commit 4a8eeb5 with an
empty home folder, on 8 cores shared with layout runs and three long random simulations.

.. list-table::
   :header-rows: 1
   :widths: 40 20

   * - Phase
     - Time
   * - ``make lint``
     - 158 s
   * - ``make test COVERAGE=yes``
     - 3273 s
   * - ``make elab``
     - 4 s
   * - ``make mutants``
     - 410 s
   * - ``make formal``
     - 71 s
   * - ``make coverage-report``
     - 4 s

``make formal`` passed every task listed above and the four proof simulations in Verilator and
in the four-state simulator.

The tests ran once with the coverage counters on, over the unit tests and the default top-level
tests: 84 passed, and ``top_load_gap`` and ``top_load_gap_small`` failed on their targets as the
known-issues list says, so their coverage is not counted. The longest tests were
``top_perf_front_scattered`` (174 s) and ``top_perf_front_mesh`` (117 s), and most of the phase
was spent building on the shared machine. The test phase took 1676 s at 3e8adb5 on a less loaded
machine. The top-level build at b6c1789 costs 2.1 times the CPU time per clock of 81b38b3,
because the design's per-clock simulation code grew from 5.6 MB to 8.7 MB, most of it in
``dm_setup`` and ``dm_pa`` around the cross-product determinants on the shared row adder.

Over all the runs the RTL reached 97.9% of its lines (7641 of 7804) and 97.3% of its branches
(2319 of 2384), and all 40 cover points. By unit, only ``blend`` is below 90% of branches (92.4%
of lines, 86.6% of branches), in its FP16 and normalized datapaths (``dm_blend_half.sv``,
``dm_blend_unorm.sv``).

``make mutants`` killed 25 of the 30 rows, proved three equivalent (M007, M020, M021) with their
SymbiYosys miters and ran the two waived rows, in 410 s. The reasons are in
``dv/mutants/README``.
