# Run by dv/scripts/mutants.py, which writes clean.f, mutant.f and mutant.map two folders above
# each task's src folder

[tasks]
lemma
prove
cover

[options]
lemma: mode prove
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20

[engines]
lemma: abc pdr
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
# The lemma takes every RAM read as a free value
lemma: read_slang -DSYNTHESIS --ignore-initial -f ../../clean.f M020_lemma.sv --top M020_lemma --blackboxed-module dm_ram_1r1w
lemma: delete t:dm_ram_1r1w
# The read data of the deleted RAMs must be free, not tied to zero by the setundef below
lemma: setundef -undriven -anyseq
~lemma: read_slang -DSYNTHESIS --ignore-initial --libmap ../../mutant.map -f ../../clean.f -f ../../mutant.f M020_miter.sv --top M020_config
prep
memory_map
opt_clean
# Words past the end of an array whose size is no power of two read as zero, not as a free value
# in each copy
setundef -undriven -zero
techmap
setundef -zero
setundef -init -zero
async2sync

[files]
dv/mutants/proofs/M020_lemma.sv
dv/mutants/proofs/M020_miter.sv
