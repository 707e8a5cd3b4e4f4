# Run by dv/scripts/mutants.py, which writes clean.f, mutant.f and mutant.map two folders above
# each task's src folder

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc &get -n; &scorr; &put; pdr
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --ignore-initial --libmap ../../mutant.map -f ../../clean.f -f ../../mutant.f M021_env.sv M021_miter.sv --top M021_config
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
dv/mutants/proofs/M021_env.sv
dv/mutants/proofs/M021_miter.sv
