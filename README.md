# Dormouse-TBR

Dormouse-TBR is the tile-based binner and ordered raster back end of a handheld console GPU,
written in SystemVerilog for one 320 MHz clock in ASAP7. The front end takes draw state from a
command ring and post-transform vertices from the vertex shader, rejects and culls, sets up
triangles and bins them into 32x32-pixel bins in memory. The back end walks the bins' tiles,
rasterizes 8x8 blocks into groups of four 2x2 quads, tests depth early where it can, sends groups
to the fragment shader, takes the shaded colours back in any order, and tests, blends and stores
in submission order per pixel.

```
 APB ──> dm_regs                                   AXI4 x2 (256b) <──> dm_mem_switch
                                                                     ^  ^  ^  ^  ^
 command ring ──> dm_cmd ──> dm_pa ──> dm_setup ──> dm_binner ──> dm_list_writer
                  vertices ──┘                                     │ job queue (2)
                                                                   v
 dm_tile_sched ──> dm_tile_fetch ──> dm_raster ──> dm_depth (early, HiZ) ──> dm_interp ──> groups out
                                                     ^ tags                                    │
 shaded returns ──> dm_scoreboard (hold, order) ──> dm_depth (late) ──> dm_blend         fragment shader
                                        dm_tile_buffer x2 <──> dm_resolve (load, store)
```

## Features

See [Status](#status) for what runs end to end today.

- Triangle lists, strips and fans with primitive restart; NaN, frustum, back-face and
  zero-area rejection; a +-8192-pixel guard band at 1/256-pixel precision.
- Exact integer edge equations with the top-left rule, an FP32 depth plane anchored at a vertex
  and evaluated exactly in fixed point, correctly rounded FP32 reciprocals.
- Exact edge-against-bin binning, four bins per clock, order-preserving per-bin lists in
  geometrically growing chunks in a driver-given ring, write combining, and partial renders when
  the ring runs out.
- Tile orders row-major, serpentine and Morton super-tiles; 32x32, 32x16 and 16x16 tiles; list
  prefetch up to eight tiles ahead with reorder by AXI ID.
- 8x8 block then quad rasterization, one group of up to four quads per clock, 1x and 4x MSAA.
- Hierarchical Z, early and late depth and stencil in one read-modify-write pipeline.
- FP32 perspective-correct barycentrics and depth for 16 pixels per clock.
- 128-tag ordering scoreboard with a 16 KB holding buffer and per-location retire order.
- Two tile buffers shared out as eight tile slots (one, two or four a buffer by tile size and
  layer count), each handed to its next tile at its tile's marker; blend for RGBA8, RGB10A2 and
  RGBA16F with every standard factor and equation, write masks and fast clear with clear values
  per slot; MSAA box resolve, tile load and store at bank width through a staging RAM.
- Two AXI4 256-bit manager ports behind a weighted iSLIP switch; an APB4 register file with
  interrupts and counters. The register header is `sw/include/dm_tbr_regs.h`, and a test checks
  it against the specification's register tables.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | The design, one module per file, with file lists in `rtl/filelists/` (`dm_tbr.f` is the whole design, `dm_sim_macros.f` the RAM macro models for simulation only) |
| `dv/` | Unit testbenches (`dv/units`), the top-level C++ harness (`dv/tb`), the C++ reference model (`dv/model`), formal proofs (`dv/formal`), mutants (`dv/mutants`), the gate-level reset bench (`dv/gate`), coverage exclusions (`dv/coverage`), the known-issues list (`dv/known_issues.txt`). The tests generate their inputs, so there is no `dv/tests` folder yet |
| `doc/` | `interface.rst` (the specification), `architecture.rst`, `design_review.rst`, `verification.rst` |
| `syn/` | Constraints and layout settings |
| `tools/` | Everything that drives the team's synthesis, layout, simulation and equivalence tools |
| `sw/include/` | The register header |

## Building and testing

The test command is `make test`. `.ci/run` installs what it needs and runs `make lint`, `make test
COVERAGE=yes`, `make elab`, `make mutants`, `make formal` and `make coverage-report`. The tools and
their versions are listed in `tools/README.rst`. Verilator, slang, Yosys, ABC and SymbiYosys come
with the machine, as do the team's synthesis tools.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped file list |
| `make test` | Every unit and top-level test on fixed seeds; known failures are listed in `dv/known_issues.txt` |
| `make test LONG=yes` | The same with the long top-level scenes (4K target, 4x partial renders, long random runs) |
| `make elab` | Synthesis reads the whole design, and the RAM and FIFO wrappers alone at shapes that cover each way they are built, and refuses latches, loops, undriven and multiply driven nets, and indices that can pass the end of an array |
| `make mutants` | The 30 rows of the mutant table, each applied to a copy of `rtl/` and run against its test |
| `make formal` | The scoreboard and switch proofs, and the simulations that run the same properties as assertions, in Verilator and in the four-state simulator |
| `make coverage` | Every test built again with line, branch and cover-point counters, checked against 90% |
| `make test COVERAGE=yes`, then `make coverage-report` | The same checks with the counters in the test builds, as CI runs them |
| `make synth` | Synthesis of the whole design, or of one unit with `SYNTH_TOP=dm_<unit>` |
| `make pnr PNR_TOP=dm_<unit>` | Synthesis, then the router under the stock OpenROAD flow for ASAP7, one unit at a time from `syn/config.mk` and `syn/constraints.sdc`, then the equivalence checker on the routed netlist |
| `make pnr` | The release's layout sign-off: every unit as above in turn, then `make gate-reset` and `make gate-triangle` on the netlist of `make synth`, so run `make synth` first |
| `make pnr-eq PNR_TOP=dm_<unit>` | The equivalence checker alone, on a unit laid out before |
| `make gate-reset`, `make gate-triangle` | The whole design's netlist from unknown state through reset, and the top-level `triangle` scene on gates |

`make synth`, `make pnr` and the gate-level targets run outside CI.

## Status

Release 1.0 is the RTL of commit 82198d9. Every unit is built at its planned microarchitecture
and runs in the top-level tests, which compare the memory image, the group stream, every write
strobe and the counters with the C++ reference model. The sign-off of the release:

| Check | Result | Make target |
|---|---|---|
| Whole-design synthesis | meets 3.125 ns before repair with 41.9 ps to spare at 82198d9 | `make synth` |
| Layout | all 16 units routed with no DRC violation and no negative slack at WC and BC, every routed netlist proved equal to its RTL, on the final RTL | `make pnr`, `make pnr-eq` |
| Gate level | the netlist of 82198d9 leaves reset with every control output known and runs the `triangle` scene like the RTL | `make gate-reset`, `make gate-triangle` |
| Long random runs | on 82198d9, `top_long_random` seeds 11, 12 and 13 (up to 4.79 million cycles), `top_long_backpressure` 21 and `top_long_reorder` 31 and 32 match the model, and `top_long_backpressure` 22 matched five of its six scenes when it was stopped for time; 160 runs of extra seeds of the random, back-pressure, reorder and order scenes pass | `make test LONG=yes` |
| CI | lint, tests, elaboration, mutants, formal and coverage pass (see Verification) | `.ci/run` |

Since the release, the two tile buffers are shared out as eight tile slots, a slot goes to its
next tile at the tile's marker, and the resolve unit reads and scatters whole bank rows (see the
architecture's sections on tile slots). A stop inside a pass leaves the block idle and the pass
resumes when the stop is cleared, a command error inside a valid pass ends the pass at the
failing packet and renders its draws, a DRAW_STATE of an invalid pass has no effect, and a store
tag is issued only after its previous write has been answered. Blend waits only for earlier
writers of its own lanes. No group waits for its block at the rasterizer: a group is held in the
scoreboard until its block is ready for its tile, and a group that tests depth or stencil in a
block that is not ready yet is tested late (see the architecture's section on groups that wait
behind the shader). The tile fetcher reads the next tile's first list line ahead of the current
tile's last lines. A tile may start one tile ahead of its slot's hand-over, and its groups wait in
the scoreboard until the slot's last loaded tile is their own (see the architecture's section on
tiles that start ahead of their slot). Other changes shorten paths without changing a cycle or a value at the units'
ports.

The current RTL is that of commit 7b85020, and later commits change only layout settings and
documents. Since a1674b5 only the rasterizer, the scoreboard and the top level's block gate have
changed. Whole-design synthesis misses 3.125 ns before repair by 7.6 ps, at an endpoint of the tile
fetcher, a unit that did not change (see Synthesis). The rasterizer and the scoreboard are laid out
at the current RTL and every other unit at a1674b5, each with no negative slack and proved equal to
its RTL, and the netlist of `make synth` at 7b85020 passes `make gate-reset` and `make
gate-triangle` (see Layout). The rates below were measured by `make test` on 595eb72, and the runs
on f9072c6, whose RTL is the current one, gave the same load-gap figures and small-triangle rates
inside the ranges given. The extra-seed runs and `top_long_random` seed 14 since the release were
made on 7bdc84a (see the test plan's section on extra seeds), the other long random scenes have not
been repeated since the release, and the mutant table has no rows on the lines added since the
release.

The current RTL has every feature of the requirements and no known data corruption or hang.
Some measured figures miss their targets, and each is a line in `dv/known_issues.txt` with what
bounds it: the raster rate on tiles that load colour and depth (13.59 against 14.4 pixels per
clock), the front end on scattered small triangles (0.193 against 0.5 per clock, bound by list
write bandwidth), the tile gap in two scenes of dense tiles between sparse ones (depth tested in
32x32 tiles, and in 16x16 tiles that walk their bin's whole list) and whole-design synthesis by
7.6 ps. The switch's read ports are busy 0.85 to 0.92 of the cycles on random lines, which is
listed too.

### Measured rates

The tile gap is the number of idle clocks at the group port between the last group of one non-empty
tile and the first group of the next, with the shader always ready. The shader returns each group's
first beat after a latency drawn uniformly from L/2 + 1 to 3L/2 + 1 clocks, where L is the latency
named in the row, or 40 in the small-triangle rows. The front-end rate runs from the first vertex
taken to the last write of the pass's records and list chunks, and the raster rates from the first
to the last group at the group port. The small-triangle scenes also leave out clocks that start with
all 128 tags in flight (none occurred). Where blending binds the back end, as with overlapping
blended small triangles at one per 7 clocks on one word, the rasterizer waits at a change of tile
until an older tile of its slot has drained and been read out. Those clocks are not counted as a
tile gap either, and no scene measures them.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Front end, triangles on up to four bins, AXI at 150 cycles and 70% ready | 0.5 triangles per clock | 0.547 | `make test TESTS=top_perf_front_bins` |
| Front end, 1920x1080 mesh of 10-pixel cells, AXI at 150 cycles and 70% ready | 0.5 triangles per clock | 0.594 | `make test TESTS=top_perf_front_mesh` |
| Raster, four opaque full-screen layers, shader latency 40 | 14.4 pixels per clock | 15.66 | `make test TESTS=top_perf_raster_40` |
| Raster, four opaque full-screen layers loading colour, shader latency 40 | 14.4 pixels per clock | 15.66 | `make test TESTS=top_load_gap` |
| Raster, four opaque full-screen layers loading colour and depth, shader latency 40 | 14.4 pixels per clock | 13.59 (missed) | `make test TESTS=top_load_gap` |
| Raster, two cleared opaque layers in 32x32 tiles, shader latency 40 | 14.4 pixels per clock | 15.61 | `make test TESTS=top_slot_two_layer` |
| Small triangles, one pixel each over 128x128 | 0.5 per clock | 0.702 to 0.727 (seeds 1 to 3) | `make test TESTS=top_perf_small` |
| Small triangles inside 8x8 blocks, one-layer 32x32 tiles, opaque, blended, write-masked or with a random blend state | 0.5 per clock | at least 0.662 | `make test TESTS=top_perf_small` |
| Small triangles inside 8x8 blocks, one-layer 32x32 tiles, depth tested (opaque, blended with a random state and mask, or with the depth stored) or stencil tested | 0.5 per clock | at least 0.596 | `make test TESTS=top_perf_small` |
| Gap between non-empty tiles, shader latency 40 | at most 16 cycles | at most 1 | `make test TESTS=top_perf_raster_40` |
| Gap between non-empty tiles, shader latency 120 | at most 16 cycles | at most 8 | `make test TESTS=top_perf_raster_120` |
| Gap between non-empty tiles that load colour and depth, shader latency 40 | at most 16 cycles | at most 7 (mean 1.5) | `make test TESTS=top_load_gap` |
| Gap between non-empty tiles that load colour and depth, shader latency 120 | at most 16 cycles | at most 3 (mean 1.2) | `make test TESTS=top_load_gap` |
| Gap between non-empty tiles that load colour, shader latency 40 | at most 16 cycles | at most 1 (mean 1.0) | `make test TESTS=top_load_gap` |
| Gap between non-empty tiles that load colour, shader latency 120 | at most 16 cycles | at most 8 (mean 1.3) | `make test TESTS=top_load_gap` |
| Gap at the resume of a partial render, 32x32 tiles loading colour and depth, shader latency 40 | at most 16 cycles | 1 (mean 1.0 over 2 resumes) | `make test TESTS=top_load_gap_resume` |
| Gap between 16x16 tiles loading RGBA8, shader latency 40, memory at 190 cycles | at most 16 cycles | at most 5 (mean 1.1) | `make test TESTS=top_load_gap_small` |
| Gap between 16x16 tiles loading RGBA8, shader latency 40, memory at 150 cycles | at most 16 cycles | at most 4 (mean 1.1) | `make test TESTS=top_load_gap_small` |
| Gap between 32x32 tiles of two cleared opaque layers, shader latency 40 | at most 16 cycles | at most 1 (mean 1.0) | `make test TESTS=top_slot_two_layer` |
| Gap between 32x32 tiles of small one-pixel triangles, shader latency 40 | at most 16 cycles | at most 2 (seeds 1 to 3) | `make test TESTS=top_perf_small` |
| Gap between 32x32 tiles of small triangles inside 8x8 blocks, opaque | at most 16 cycles | at most 2 | `make test TESTS=top_perf_small` |
| Gap between 32x32 tiles of small triangles inside 8x8 blocks, blended, write-masked or with a random blend state | at most 16 cycles | at most 2 | `make test TESTS=top_perf_small` |
| Gap between 32x32 tiles of small triangles inside 8x8 blocks, depth or stencil tested | at most 16 cycles | at most 7 | `make test TESTS=top_perf_small` |
| Gap between deep 4x 32x16 tiles of small depth-tested triangles, three targets (rate 0.063 to 0.064, printed) | at most 16 cycles | at most 11 | `make test TESTS=top_perf_small` |
| Gap between 32x32 tiles of 100 to 160 and of 1 to 15 small triangles in turn | at most 16 cycles | 16, 6 and 14 (seeds 1 to 3) | `make test TESTS=top_perf_small` |
| The same, depth tested | at most 16 cycles | 68 (missed), 16 and 8 (seeds 1 to 3) | `make test TESTS=top_perf_small_tiles` |
| Gap between 16x16 tiles, one of 100 to 160 small triangles in eight, the others of 1 to 3 | at most 16 cycles | 258, 252 and 292 (missed) | `make test TESTS=top_perf_small_tiles` |
| Barycentric error against double precision | 2^-14 | 2^-23.7 | `make test TESTS=top_perf_front_bins` and the other five `top_perf_*` tests |
| Setup alone | 0.5 triangles per clock | 1.000 | `make test TESTS=setup` |
| Binner walk | 4 bins per clock | 3.98 | `make test TESTS=binner` |
| Rasterizer alone | 14.4 pixels per clock | 15.75 | `make test TESTS=raster` |
| Depth admission, early groups beside retired beats | 1 group per clock | 1.000 | `make test TESTS=depth` |
| Interpolator | 16 pixels per clock | 16.00 | `make test TESTS=interp` |
| Scoreboard issue | 1 group per clock | 1.000 | `make test TESTS=scoreboard` |
| List writer, 10-pixel strip sweeping 1920 pixels | at most 89.6 bytes per triangle (44.8 B per clock at 0.5 triangles per clock) | 72.8 | `make test TESTS=list_writer_perf` |
| Reads and writes in flight per AXI port | 80 | 80 and 80 | `make test TESTS=mem_switch` |
| Tile store in steady state, 1x RGBA8 and 4x resolved | 32 bytes per clock | 47.1 and 47.1 | `make test TESTS=resolve_rate` |
| Tile load in steady state, 1x and 4x RGBA8 | 32 bytes per clock | 32.0 and 32.0 | `make test TESTS=resolve_rate` |

The resolve unit stores a tile's blocks in the order they drain. The store reads whole bank rows
into a 40-line staging RAM, so a block pair is read out long before memory has taken its lines, and
writes up to 47 B/clk when both ports have room. Tiles take the eight slots in turn, a slot goes to
its next tile at the tile's marker, and the next tile's groups wait in the scoreboard per block
until the block has drained, been read out, cleared and, where the tile loads, loaded. Loads are
walked ahead and scattered a bank row per clock. With these, 16x16 tiles that load keep up to 23
tiles between their first load request and their last store response. Tiles that load colour and
depth rasterize at 13.59 pixels per clock, with a read-out of 251.3 cycles a tile at the ports, and
the time is lost to stalls inside the tiles. Small triangles in one-layer 32x32 tiles keep the gap
where the back end keeps up with them, because no group waits for its block at the rasterizer, a
tile may start one tile ahead of its slot's hand-over, and the fetcher reads the next tile's first
list line ahead. On extra seeds 4 to 9, run on ba88cff, whose fetcher differs from the current one
only in register forms that change no cycle, every small-triangle gap was at most 16 (16 once,
on one-pixel triangles) and every rate at least 0.565. Within a pass, loads and stores are ordered
by tile, so the first tile after a partial render starts 1 raster cycle after the last group of
the job before. At shader latency 120 the raster rate falls to 10.66 pixels per clock, because 128
groups in flight no longer cover the round trip (not a target). Scattered small triangles on
1920x1080 bin at 0.193 per clock against 0.5, because their 214 bytes of list writes per triangle
exceed the two ports' write capacity (`make test TESTS=top_perf_front_scattered`). Each miss is
listed as a known issue.

### Synthesis

Slack is at the slow corner and 3.125 ns, by ideal clocks with wires estimated from fan-out
before any repair, and a negative figure fails the target. Synthesis also prints an estimate
after buffering and placement, but the tables keep the stricter figure.

The current RTL (`make synth` at commit 7b85020) comes to 3.67 million cells, 681 thousand of them
registers, area 750,894 um2, and misses 3.125 ns before repair by 7.6 ps at one endpoint, a bit of
the tile fetcher's reference count of a state line (`line_gained_q`), whose path starts at the read
row register of the state side RAM. The next endpoint has 5.5 ps to spare, and blend's RGBA16F
product registers follow at +142.1 ps as before. The tile fetcher did not change, and at a1674b5,
before the rasterizer, scoreboard and gate changed, none of its endpoints was among the 300 worst.
Synthesis sizes cells by its own layout estimate rather than by the figure reported here, and a
small change of the text draws the cells anew, so endpoints of unchanged units can move by 100 ps or
more between runs. A second attempt kept the bits that a reference gain flips in a register, so
that the late lookup only selects them, and missed by 156.6 ps at the fetcher's state request
register instead, so it was not kept. The miss is listed as a known issue with its best figure.

Each unit alone (`make synth SYNTH_TOP=dm_<unit>`), run on the unit's RTL as of the commit
given:

| Unit | Worst slack | Cells | Commit |
|---|---|---|---|
| dm_cmd | +647 ps | 20 k | 4e44dd5 |
| dm_pa | +270 ps | 247 k | 090b26e |
| dm_setup | +216 ps | 320 k | 73fb2ca |
| dm_binner | +863 ps | 46 k | 05edbc5 |
| dm_list_writer | +483.4 ps | 147 k | 7e8ea74 |
| dm_tile_sched | +580 ps | 22 k | 4ee8336 |
| dm_tile_fetch | +25.6 ps | 113 k | a1674b5 |
| dm_raster | +581.3 ps | 143 k | 7b85020 |
| dm_depth | +202.4 ps | 368 k | a1674b5 |
| dm_interp | +226 ps | 529 k | 3026bbc |
| dm_scoreboard | +251.4 ps | 130 k | 7b85020 |
| dm_tile_buffer | +563 ps | 252 k | f9cfbde |
| dm_blend | +130 ps | 950 k | 433b5dd |
| dm_resolve | +119 ps | 389 k | 38ef201 |
| dm_mem_switch | +1211 ps | 86 k | 73fb2ca |
| dm_regs | +1242 ps | 3 k | 73fb2ca |

The tile fetcher alone has its worst endpoints at the state lines' reference counts (+25.6 ps),
where synthesis of the unit alone takes a count's late enable into its increment. In the whole
design these endpoints lie outside the 300 worst, all of which are at +142.1 ps or more.

### Layout

The rasterizer and scoreboard rows are from `make pnr PNR_TOP=dm_<unit>` on the current RTL, and
every other row is from `make pnr` on a clean checkout of a1674b5, whose RTL of those units is the
current one, all under the port timing described below. The first run at a1674b5 (the make files of cea7a70) laid out and proved 15 units and passed `make
gate-reset`, and then stopped in the resolve unit's layout and in the gate-level build when the
build disk filled up. `make synth` and then `make pnr PNR_UNITS=dm_resolve` on the same RTL with
the make files of 089468c gave the resolve row and the gate-level results below. No ECO or metal change is used. The
repairs of the scoreboard and the rasterizer keep 10 ps of hold margin (`syn/config.mk`), because
without it the scoreboard's BC hold failed by 0.2 ps at one RAM macro data pin at e0a51bd, and the
rasterizer's by 0.3 ps at a data pin of its primitive FIFO's RAM macro at b99e195.

The whole design is 3.68 million cells, far past the 40,000 at which the requirements allow a
layout unit by unit, so each of the 16 units is laid out alone from `syn/config.mk` and
`syn/constraints.sdc` (`make pnr PNR_TOP=dm_<unit>`), at WC and BC, and its routed netlist is
proved equal to its RTL in the same target. A unit fails on an unrouted net, a DRC violation, a
negative setup or hold slack at either corner, or a netlist not proved equal. `make pnr` runs every
unit in turn, then `make gate-reset` and `make gate-triangle` on the netlist that `make synth`
wrote, and fails if any of these fails or that netlist is missing, missed the clock or is not of
the current RTL, so `make synth` runs first. The layouts keep about 60 GB in `build/pnr`, and the gate-level
build needs more room beside them. The top module's own logic (the reset synchronizer,
the group gate between the rasterizer and the depth unit, and the connections) belongs to no unit,
so it is laid out in no run. It is timed inside the whole design by `make synth` and simulated at
gate level. Four units are laid out at reduced size through parameters of their own RTL that keep every stage: the interpolator with four pixels of arithmetic (`Pixels=4`)
instead of sixteen, blend with four lanes of arithmetic per bank word (`Lanes=4`) instead of
sixteen, the tile buffer with one colour and one depth-stencil bank (`Banks=1`, 80 of its 320
RAM macros) and the list writer with 128-word tail table banks (`TableWords=128`, 149 of its 389
macros). Slacks are in ps.

| Unit | Size | Cells | Area (um2) | WC setup | WC hold | BC setup | BC hold | DRC | Equivalence | Commit |
|---|---|---|---|---|---|---|---|---|---|---|
| dm_regs | full | 3,913 | 542 | +1381.3 | +55.5 | +1682.9 | +15.0 | 0 | equal | a1674b5 |
| dm_cmd | full | 24,603 | 4,054 | +813.7 | +52.6 | +1646.8 | +1.0 | 0 | equal | a1674b5 |
| dm_binner | full | 53,386 | 8,174 | +1267.4 | +25.0 | +1784.4 | +10.5 | 0 | equal | a1674b5 |
| dm_pa | full | 272,392 | 38,268 | +1145.1 | +34.7 | +1888.8 | +5.9 | 0 | equal | a1674b5 |
| dm_setup | full | 354,393 | 51,307 | +1056.8 | +45.1 | +1993.5 | +15.2 | 0 | equal | a1674b5 |
| dm_interp | `Pixels=4` | 170,808 | 28,037 | +691.0 | +30.4 | +1614.5 | +12.9 | 0 | equal | a1674b5 |
| dm_tile_sched | full | 29,154 | 6,896 | +1019.5 | +41.8 | +1650.7 | +15.4 | 0 | equal | a1674b5 |
| dm_mem_switch | full | 108,938 | 26,143 | +1483.3 | +17.0 | +1680.7 | +14.7 | 0 | equal | a1674b5 |
| dm_scoreboard | full | 160,253 | 37,044 | +1539.5 | +34.8 | +2038.8 | +17.0 | 0 | equal | b99e195 |
| dm_tile_fetch | full | 144,198 | 45,981 | +724.2 | +40.1 | +1658.8 | +8.9 | 0 | equal | a1674b5 |
| dm_tile_buffer | `Banks=1` | 117,949 | 33,781 | +1589.5 | +29.6 | +1727.0 | +10.9 | 0 | equal | a1674b5 |
| dm_list_writer | `TableWords=128` | 153,757 | 36,960 | +1364.9 | +42.5 | +2062.5 | +1.4 | 0 | equal | a1674b5 |
| dm_raster | full | 164,912 | 26,899 | +982.9 | +34.8 | +2005.5 | +14.7 | 0 | equal | 8a895d2 |
| dm_blend | `Lanes=4` | 340,380 | 43,801 | +687.4 | +37.7 | +1628.4 | +18.4 | 0 | equal | a1674b5 |
| dm_resolve | full | 500,910 | 75,140 | +701.4 | +18.6 | +1630.5 | +16.0 | 0 | equal | a1674b5 |
| dm_depth | full | 437,988 | 72,483 | +508.5 | +13.3 | +1493.3 | +7.0 | 0 | equal | a1674b5 |

Every net was routed in each unit of the table. The RAM wrapper tiles arrays from fakeregfile_64x64
and fakeregfile_32x46 only, because the router left spacing faults on M4 beside every
fakeregfile_128x64, whose power straps end 0.024 um from its pin ends. Once a unit's clock tree is
built, its ports are timed from the unit's own earliest register leaf (`syn/port_timing.tcl`).
Inputs may change from 50 ps after that leaf, outputs hold until 50 ps after it, and the 625 ps
setup delays at the ports count from the same leaf, so every unit's outputs promise the hold that
its neighbours' inputs assume. This holds only if the chip's clock tree brings the earliest register
leaf of every unit to one latency, at least the largest earliest leaf of any unit. No skew between
the units' earliest leaves is budgeted and no run times a path across two units, so hold at a unit
boundary is claimed only under that alignment. One fixed reference for all units was tried on the
register file at 467 ps (the depth unit's earliest leaf): it took 1,688 hold buffers and still
failed hold by 268 ps at BC.

The equivalence job names
the reset (rst_ni held low for two clocks), because without it the checker found no relation
between the registers of the two netlists. It runs first with x of the reference free and takes x
as don't-care only when that run gives no proof. Every row was proved equal in the first run. The
references still hold x, but only as the default input of the parallel mux that synthesis builds
for a register held in some branches (the FIFO head register, for example), and a hold mux keeps
the register whenever no branch assigns.

The resolve unit stopped in global routing on congestion beside its load line RAMs at e0a51bd
(142% at the worst edge), where one register drove the write mask pins of the 16 macros through
a net of 1,032 pins. Each half's load line RAM is now four groups of four macros that take whole
words, so the mask pins are tied, and each group has its own registers for the write enable,
write pair, read enable and read pair. The unit then routed with every net and no DRC violation,
its detailed routing taking 8.1 GB.

The depth unit's six RAM FIFOs take 146 fakeregfile_32x46 macros, 23 or 25 side by side for each
entry of 1,044 or 1,123 bits, and every pin of these macros is on its left edge. With the 2 um halos
of the other units, macros placed next to each other leave 4 um gaps on their pin sides, and global
routing stopped on congestion beside the FIFO to blend. Each FIFO's macros now stand in a row of
their own, with a channel of 7.5 to 8.7 um free of cells on the pin side of every macro
(`syn/depth_macros.tcl`), and the unit is laid out at 40% utilization instead of 45%. The FIFOs keep
their 32 entries. The output FIFOs need about 20 to cover credits that come back up to 19 cycles
after admission, far beyond the 4,096 bits that the wrapper builds from flops, and each macro is 32
deep anyway, so a shallower FIFO would save no macro. The routed depth unit is proved equal to its
RTL.

The whole design's netlist leaves reset with every valid, ready, interrupt and AXI and APB
handshake output known when it starts from unknown state (`make gate-reset`), and it runs the
top-level `triangle` scene like the RTL (`make gate-triangle`). One build of the 3.6 million-cell
netlist does not fit in memory here, so the gate-level run cuts the netlist by unit into four
parts, builds each on plain cell models written from the Liberty functions, and joins them in a
generated C++ model behind the block's ports. `make gate-cells` checks every plain cell model
against the kit's model, and `make gate-split-check` checks the join against one build of the
whole binner netlist.

On the netlist of `make synth` at 7b85020, the current RTL, `make gate-reset` passed (reset
checked after 220 cycles) and `make gate-triangle` ran the scene like the RTL (144 groups in
3160 cycles). They were run directly on that netlist, not as steps of `make pnr`, which refuses a
netlist that missed the clock. `make gate-cells` (134,952 outputs compared, no error) and `make
gate-split-check` (2000 cycles against one build of the whole binner netlist, no error) last ran
on the release netlist (82198d9) and were not run since, because the cell library and the way the
netlist is cut have not changed.

### Verification

The figures below are from one run of `.ci/run` on a clean clone of commit 0f38b6c (the current
RTL) with an empty home folder, in 57 minutes. Every step passed. Later commits change only
documents.

| Check | Result | Make target |
|---|---|---|
| Lint | every file list clean with Verilator and slang (91 s) | `make lint` |
| Tests | 101 unit and top-level tests pass, `top_load_gap` and `top_perf_small_tiles` fail as listed (1643 s) | `make test` |
| Elaboration | no latch, loop, undriven or multiply driven net, and no index past an array's end (4 s) | `make elab` |
| Mutants | 25 killed, 3 proved equivalent by SymbiYosys miters, 2 waived (1532 s) | `make mutants` |
| Formal | scoreboard order and free list proved unbounded, whole scoreboard to depth 15, switch bounded wait proved unbounded; each property also runs in simulation, in Verilator and in four states, with the scoreboard's block ready input tied high and its slot generations driven so that no group is held (64 s) | `make formal` |
| Coverage | 98.2% of lines, 97.5% of branches, 54 of 54 cover points reached | `make test COVERAGE=yes`, `make coverage-report` |

`doc/verification.rst` is the test plan.

## Known issues

Each line of `dv/known_issues.txt` is a failing test, a missed target, a missing feature or a
weakness of the testbench, with its reason. The main ones:

- Tiles that load colour and depth rasterize at 13.59 pixels per clock against 14.4, with the
  time lost to stalls inside the tiles, which were not traced.
- Scattered small triangles on 1920x1080 bin at 0.193 per clock against 0.5, bound by list
  write bandwidth.
- The group port cannot show whether a depth-tested group was tested early or late, so the
  top-level tests accept either where timing decides it.
- The fetcher's read-ahead leaves out tiles of one list line. The dense-and-sparse scene aims at
  them and meets the tile gap, with 16 cycles on one seed.
- Two scenes of dense tiles between sparse ones miss the tile gap: depth tested in 32x32 tiles
  (68 on one seed of three, not traced), and in 16x16 tiles, which walk their bin's whole list.
  Three short tiles in a row can leave a gap above 16 in a layout of one slot a buffer (by
  arithmetic, not measured).
- Whole-design synthesis misses 3.125 ns by 7.6 ps in the tile fetcher, which did not change.
- The long random runs but for one seed and a mutant draw over the lines added since the
  release have not been repeated.
- The scoreboard's wait bound and its hold of groups in blocks that are not ready are checked
  only in simulation, and blended passes to the same samples of one word run at one per 7 clocks
  (10 in RGBA16F).
- No mutant breaks the resolve unit's order table, so its top-level checks have not been seen to
  fail.
