# M020: the list writer's job_has_rec_q resets to one. The flag is read only in the allocation
# stage, and every beat reaches that stage in the run phase, which is entered only with a ring
# reset that clears the flag. The flag, the phase and the valid bits from the issue register to
# the allocation stage are left unmatched, so that each proof holds them from reset.

[gold]
read_slang -DSYNTHESIS --ignore-initial --keep-hierarchy -f gold.f --top dm_list_writer
read_verilog power_on.v
blackbox dm_ram_*
hierarchy -top dm_eqy_top
prep -top dm_eqy_top
flatten
opt_clean

[gate]
read_slang -DSYNTHESIS --ignore-initial --keep-hierarchy -f gate.f --top dm_list_writer
read_verilog power_on.v
blackbox dm_ram_*
hierarchy -top dm_eqy_top
prep -top dm_eqy_top
flatten
opt_clean

[match *]
gold-nomatch u_dut.phase_q
gate-nomatch u_dut.phase_q
gold-nomatch u_dut.u_issue.issue_valid_q
gate-nomatch u_dut.u_issue.issue_valid_q
gold-nomatch u_dut.u_hits.s3_valid_q
gate-nomatch u_dut.u_hits.s3_valid_q
gold-nomatch u_dut.u_hits.s4_valid_q
gate-nomatch u_dut.u_hits.s4_valid_q
gold-nomatch u_dut.u_hits.job_has_rec_q
gate-nomatch u_dut.u_hits.job_has_rec_q

[collect *]
bind started_q
bind power_on_rst_n

[strategy pdr]
use sby
engine abc pdr
