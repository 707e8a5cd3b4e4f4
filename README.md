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
- Double-buffered tile buffer, blend for RGBA8, RGB10A2 and RGBA16F with every standard factor
  and equation, write masks and fast clear; MSAA box resolve, tile load and store.
- Two AXI4 256-bit manager ports behind a weighted iSLIP switch; an APB4 register file with
  interrupts and counters. The register header is `sw/include/dm_tbr_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | The design, one module per file, with file lists in `rtl/filelists/` (`dm_tbr.f` is the whole design, `dm_sim_macros.f` the RAM macro models for simulation only) |
| `dv/` | Unit testbenches (`dv/units`), the top-level C++ harness (`dv/tb`), the C++ reference model (`dv/model`), formal proofs (`dv/formal`), mutants (`dv/mutants`), coverage exclusions (`dv/coverage`), the known-issues list (`dv/known_issues.txt`). The tests generate their inputs, so there is no `dv/tests` folder yet |
| `doc/` | `interface.rst` (the specification), `architecture.rst`, `design_review.rst`, `verification.rst` |
| `syn/` | Constraints and layout settings |
| `tools/` | Everything that drives the team's synthesis, layout, simulation and equivalence tools |
| `sw/include/` | The register header |

## Building and testing

The test command is `make test`. `.ci/run` installs what it needs and runs `make lint`,
`make test COVERAGE=yes`, `make elab`, `make mutants`, `make formal` and `make coverage-report`. The tools and their
versions are listed in `tools/README.rst`. Verilator, slang, Yosys, ABC and SymbiYosys come with
the machine, as do the team's synthesis tools.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped file list |
| `make test` | Every unit and top-level test on fixed seeds; known failures are listed in `dv/known_issues.txt` |
| `make test LONG=yes` | The same with the long top-level scenes (4K target, 4x partial renders, long random runs) |
| `make elab` | Synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | The 30 rows of the mutant table, each applied to a copy of `rtl/` and run against its test |
| `make formal` | The scoreboard and switch proofs, and the simulations that run the same properties as assertions |
| `make coverage` | Every test built again with line, branch and cover-point counters, checked against 90% |
| `make test COVERAGE=yes`, then `make coverage-report` | The same checks with the counters in the test builds, as CI runs them |
| `make synth` | Synthesis of the whole design, or of one unit with `SYNTH_TOP=dm_<unit>` |

`make pnr` is not written yet and fails.

## Status

Every unit is built at its planned microarchitecture and runs in the top-level tests, which
compare the memory image, the group stream and the counters with the C++ reference model. The
tests named in `dv/known_issues.txt` still fail, and the figures below that miss their targets
are listed there too. The block is not ready for release, because it misses the tile-gap target
and some timing targets, and `make pnr` is not written.

### Measured rates

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Front end, triangles on up to four bins, AXI at 150 cycles and 70% ready | 0.5 triangles per clock | 0.560 | `make test TESTS=top_perf` |
| Raster, four opaque full-screen layers | 14.4 pixels per clock | 15.64 | `make test TESTS=top_perf` |
| Small triangles | 0.5 per clock | 0.676 | `make test TESTS=top_perf` |
| Gap between non-empty tiles | at most 16 cycles | at most 26 | `make test TESTS=top_perf` |
| Barycentric error against double precision | 2^-14 | 2^-23.7 | `make test TESTS=top_perf` |
| Setup alone | 0.5 triangles per clock | 1.000 | `make test TESTS=setup` |
| Binner walk | 4 bins per clock | 3.98 | `make test TESTS=binner` |
| Rasterizer alone | 14.4 pixels per clock | 15.75 | `make test TESTS=raster` |
| Depth admission, early groups beside retired beats | 1 group per clock | 1.000 | `make test TESTS=depth` |
| Interpolator | 16 pixels per clock | 16.00 | `make test TESTS=interp` |
| Scoreboard issue | 1 group per clock | 1.000 | `make test TESTS=scoreboard` |
| List writer, 10-pixel strip sweeping 1920 pixels | 72 bytes per triangle | 72.8 | `make test TESTS=list_writer_perf` |
| Reads and writes in flight per AXI port | 80 | 80 and 80 | `make test TESTS=mem_switch` |
| Tile store, resolved RGBA8 | 32 bytes per clock | 32.5 | `make test TESTS=resolve_rate` |
| Tile load, 1x and 4x RGBA8 | 32 bytes per clock | 26.9 and 31.1 | `make test TESTS=resolve_rate` |

Most gaps between tiles are short (mean 1.4 cycles), but a tile can wait for its buffer while
the resolve unit still stores the buffer's previous tile. That store first waits for the tile's
first two blocks to drain, and the two steps together take about as long as rendering a tile.
The tile-load figure is measured over one tile from its first returned beat, and the test's
memory alone takes 133 to 137 clocks to return a 1x tile, so that measure stays below 32.

### Synthesis

Each unit was synthesized alone at the slow corner and 3.125 ns
(`make synth SYNTH_TOP=dm_<unit>`). Slack is by ideal clocks, with wires estimated from fan-out
before any repair, and a negative figure fails the target. The figures of dm_binner, dm_interp
and dm_regs come from earlier runs, and their RTL has not changed since. Synthesis also prints an
estimate after buffering and placement, which met 3.125 ns in the final runs of dm_raster and
dm_tile_fetch and in the whole-design run, but the table keeps the stricter figure.

| Unit | Worst slack | Cells |
|---|---|---|
| dm_cmd | +647 ps | 20 k |
| dm_pa | +169 ps | 217 k |
| dm_setup | +106 ps | 279 k |
| dm_binner | +183 ps | 44 k |
| dm_list_writer | +132 ps | 113 k |
| dm_tile_sched | +392 ps | 22 k |
| dm_tile_fetch | -1829 ps | 98 k |
| dm_raster | -201 ps | 144 k |
| dm_depth | -85 ps | 288 k |
| dm_interp | +92 ps | 525 k |
| dm_scoreboard | +76 ps | 112 k |
| dm_tile_buffer | +701 ps | 137 k |
| dm_blend | +43 ps | 935 k |
| dm_resolve | -41 ps | 242 k |
| dm_mem_switch | +1090 ps | 85 k |
| dm_regs | +1281 ps | not recorded |

The whole design was synthesized once, before the last rate and timing changes of the units
(`make synth`, 104 minutes). It came to 3.08 million cells, 598 thousand of them registers,
and its worst slack was -2482.7 ps on a path from the depth unit's item register into its plane
evaluation. That path is no longer among the 30 worst of the depth unit's own run on the final
RTL, but the whole design was not synthesized again.

### Verification

The figures below are from one run of `.ci/run` on a clean clone, which took 30 minutes
on 8 cores shared with other work. Now that every unit runs at the top level, CI aims at half an
hour. The mutants take 16 of the 30 minutes.

| Check | Result | Make target |
|---|---|---|
| Lint | every file list clean with Verilator and slang | `make lint` |
| Tests | 59 unit and top-level tests pass, besides the three known failures | `make test` |
| Elaboration | no latch, loop, undriven or multiply driven net | `make elab` |
| Mutants | 25 killed, 2 waived, 3 marked equivalent but unproved, of 30 | `make mutants` |
| Formal | scoreboard order and free list proved unbounded, whole scoreboard to depth 15, switch bounded wait proved unbounded; each property also runs in simulation | `make formal` |
| Coverage | 97.6% of lines, 97.1% of branches, 36 of 36 cover points | `make test COVERAGE=yes`, `make coverage-report` |

`doc/verification.rst` is the test plan.

## Known issues

Each line of `dv/known_issues.txt` is a failing test, a missed target, a missing feature or a
weakness of the testbench, with its reason. The main ones:

- The gap between non-empty tiles reaches 26 cycles against 16 (above).
- dm_tile_fetch, dm_raster, dm_depth and dm_resolve miss 3.125 ns in synthesis, and the whole
  design was not synthesized on the final RTL.
- The list writer writes 72.8 bytes per triangle against 72, because the ring layout itself needs
  that many lines.
- Tile loads measure 26.9 B/clk at 1x against 32 in the resolve test (above).
- Three mutant rows are marked equivalent, but their proofs do not finish (M007, M020, M021).
- `make pnr` and the gate-level checks that follow it are not written.
