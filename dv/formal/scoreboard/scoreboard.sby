# Scoreboard proofs at small sizes. The order tables (four tags, two blocks per tile) and the
# free list (four indices) are proved for every depth. The whole scoreboard (four tags, four
# holding slots, two blocks per tile) is checked to depth 15 with every input free. The cover
# tasks show that each harness reaches its deep cases, and that a retire behind a waiting group
# comes at step 13, inside that depth.
# Run each task from the repository root, for example:
#   sby -f -d <build folder>/scoreboard_order dv/formal/scoreboard/scoreboard.sby order
[tasks]
order order_tables
order_cover order_tables
freelist free_list
freelist_cover free_list
retire whole
cover whole

[options]
order: mode prove
order: depth 2
freelist: mode prove
order_cover: mode cover
order_cover: depth 12
freelist_cover: mode cover
freelist_cover: depth 12
retire: mode bmc
retire: depth 15
cover: mode cover
cover: depth 24

[engines]
order: smtbmc bitwuzla
freelist: abc pdr
order_cover: smtbmc yices
freelist_cover: smtbmc yices
retire: abc bmc3
cover: smtbmc yices

[script]
order_tables: read_slang -DSYNTHESIS dm_tbr_pkg.sv dm_scoreboard_order.sv fv_scoreboard_order_check.sv fv_scoreboard_order.sv --top fv_scoreboard_order -G TAGS=4
free_list: read_slang -DSYNTHESIS dm_scoreboard_freelist.sv fv_freelist_check.sv fv_scoreboard_freelist.sv --top fv_scoreboard_freelist
whole: read_slang -DSYNTHESIS --ignore-initial dm_tbr_pkg.sv dm_model_regfile.sv fakeregfile_32x46.sv dm_fifo.sv dm_span_read.sv dm_ram_1r1w.sv dm_rr_arb.sv dm_scoreboard_freelist.sv dm_scoreboard_order.sv dm_scoreboard.sv fv_scoreboard_check.sv fv_scoreboard.sv --top fv_scoreboard
prep -auto-top
async2sync
memory_map -formal
opt -fast
# The checker looks at two bits of each colour word, so the rest of the holding RAM is cut away
# bit by bit before the solver sees it
whole: splitcells
whole: splitnets -driver
whole: opt_clean
whole: opt -fast
retire: techmap
retire: opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/common/dm_tbr_pkg.sv
rtl/common/dm_assert.svh
rtl/common/macro_models/dm_model_regfile.sv
rtl/common/macro_models/fakeregfile_32x46.sv
rtl/common/dm_fifo.sv
rtl/common/dm_span_read.sv
rtl/common/dm_ram_1r1w.sv
rtl/common/dm_rr_arb.sv
rtl/back/dm_scoreboard_freelist.sv
rtl/back/dm_scoreboard_order.sv
rtl/back/dm_scoreboard.sv
dv/formal/scoreboard/fv_scoreboard_order_check.sv
dv/formal/scoreboard/fv_scoreboard_order.sv
dv/formal/scoreboard/fv_freelist_check.sv
dv/formal/scoreboard/fv_scoreboard_freelist.sv
dv/formal/scoreboard/fv_scoreboard_check.sv
dv/formal/scoreboard/fv_scoreboard.sv
