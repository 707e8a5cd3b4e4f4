# M021: the fetcher's cache generation gen_q resets to all ones instead of zero. Generations are
# only ever compared for equality, and a cache line takes the current generation when it is
# filled, so the mutant runs one generation behind on every filled line. Lines that were never
# filled are neither valid nor pending, which masks their stale generation in every compare. The
# generation registers and the line flags that qualify them are left unmatched, so the proof
# carries the offset from reset. The RAM wrappers are identical on both sides and stay black
# boxes, so their read data are matched inputs of the proof.

[gold]
read_slang -DSYNTHESIS --ignore-initial --keep-hierarchy -f gold.f --top dm_tile_fetch_rec
read_verilog power_on.v
blackbox dm_ram_*
hierarchy -top dm_eqy_top
prep -top dm_eqy_top
flatten
opt_clean

[gate]
read_slang -DSYNTHESIS --ignore-initial --keep-hierarchy -f gate.f --top dm_tile_fetch_rec
read_verilog power_on.v
blackbox dm_ram_*
hierarchy -top dm_eqy_top
prep -top dm_eqy_top
flatten
opt_clean

[match *]
gold-nomatch u_dut.gen_q
gate-nomatch u_dut.gen_q
gold-nomatch u_dut.line_gen_q
gate-nomatch u_dut.line_gen_q
gold-nomatch u_dut.line_valid_q
gate-nomatch u_dut.line_valid_q
gold-nomatch u_dut.line_pending_q
gate-nomatch u_dut.line_pending_q

[collect *]
bind started_q
bind power_on_rst_n

[strategy pdr]
use sby
engine abc pdr
