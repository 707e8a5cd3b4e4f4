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
lemma: read_slang -DSYNTHESIS --ignore-initial -DLEMMA --libmap ../../mutant.map -f ../../clean.f -f ../../mutant.f M007_lemma.sv M007_miter.sv --top M007_config --blackboxed-module dm_ram_1r1w
~lemma: read_slang -DSYNTHESIS --ignore-initial --libmap ../../mutant.map -f ../../clean.f -f ../../mutant.f M007_lemma.sv M007_miter.sv --top M007_config --blackboxed-module dm_ram_1r1w
delete t:dm_ram_1r1w
connect -set u_mutant.table_rd_line u_clean.table_rd_line
connect -set \u_mutant.gen_port[0].u_r_queue.ram_rd_data \u_clean.gen_port[0].u_r_queue.ram_rd_data
connect -set \u_mutant.gen_port[0].u_b_queue.ram_rd_data \u_clean.gen_port[0].u_b_queue.ram_rd_data
connect -set \u_mutant.gen_port[1].u_r_queue.ram_rd_data \u_clean.gen_port[1].u_r_queue.ram_rd_data
connect -set \u_mutant.gen_port[1].u_b_queue.ram_rd_data \u_clean.gen_port[1].u_b_queue.ram_rd_data
setundef -undriven -anyseq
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
