# Bounded wait of the switch matcher, an unbounded proof by k-induction over two steps, at full
# size (16 slots, three read or two write clients) and with four slots. Run each task from the
# repository root, for example:
#   sby -f -d <build folder>/ms_sched_reads dv/formal/mem_switch/ms_sched.sby reads
[tasks]
reads
writes
reads_small
writes_small

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
reads: read_slang -DSYNTHESIS -I rtl/common dm_tbr_pkg.sv dm_ms_sched.sv fv_ms_sched.sv --top fv_ms_sched -G CLIENTS=3
writes: read_slang -DSYNTHESIS -I rtl/common dm_tbr_pkg.sv dm_ms_sched.sv fv_ms_sched.sv --top fv_ms_sched -G CLIENTS=2
reads_small: read_slang -DSYNTHESIS -I rtl/common dm_tbr_pkg.sv dm_ms_sched.sv fv_ms_sched.sv --top fv_ms_sched -G CLIENTS=3 -G SLOTS=4
writes_small: read_slang -DSYNTHESIS -I rtl/common dm_tbr_pkg.sv dm_ms_sched.sv fv_ms_sched.sv --top fv_ms_sched -G CLIENTS=2 -G SLOTS=4
prep -top fv_ms_sched
async2sync

[files]
rtl/common/dm_tbr_pkg.sv
rtl/common/dm_assert.svh
rtl/mem/dm_ms_sched.sv
dv/formal/mem_switch/fv_ms_sched.sv
