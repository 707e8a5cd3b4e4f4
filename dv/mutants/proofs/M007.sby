# Run by dv/scripts/mutants.py, which writes clean.f, mutant.f and mutant.map two folders above
# each task's src folder

[tasks]
lemma
prove
cover

[options]
lemma: mode prove
lemma: depth 3
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
lemma: smtbmc bitwuzla
prove: abc &get -n; &scorr; &put; pdr
cover: smtbmc bitwuzla

[script]
lemma: read_slang -DSYNTHESIS --ignore-initial -DLEMMA --libmap ../../mutant.map -f ../../clean.f -f ../../mutant.f M007_lemma.sv M007_miter.sv --top M007_config
~lemma: read_slang -DSYNTHESIS --ignore-initial --libmap ../../mutant.map -f ../../clean.f -f ../../mutant.f M007_lemma.sv M007_miter.sv --top M007_config
prep
memory_map
opt_clean
# Words past the end of an array whose size is no power of two read as zero, not as a free value
# in each copy
setundef -undriven -zero
setundef -zero
setundef -init -zero
async2sync

[files]
dv/mutants/proofs/M007_lemma.sv
dv/mutants/proofs/M007_miter.sv
