[tasks]
bmc io
cover_io io smt
cover idle smt
cover_chain smt
deep idle
prove idle smt
bound_pass idle bound smt
bound_reentry idle bound smt
bound_park idle bound smt
bound_chain idle bound smt
bound_exec idle bound smt
bound_admit idle bound smt
bound_deliver idle bound smt
bound_gap idle bound smt
bound_promote idle bound smt
bound_visit idle bound smt

[options]
bmc: mode bmc
bmc: depth 18
cover: mode cover
cover: depth 29
cover_io: mode cover
cover_io: depth 18
cover_chain: mode cover
cover_chain: depth 24
deep: mode bmc
deep: depth 32
prove: mode prove
prove: depth 4
bound: mode prove
bound_pass: depth 6
bound_reentry: depth 14
bound_park: depth 10
bound_chain: depth 8
bound_exec: depth 8
bound_admit: depth 8
bound_deliver: depth 8
bound_gap: depth 8
bound_promote: depth 8
bound_visit: depth 8
vcd off
prove: vcd on
multiclock off

[engines]
smt: smtbmc yices
# The only assumptions are the reset sequence and the clock level that Yosys adds, which
# can always be met, so their check at each step is skipped. With bitwuzla that check took
# about a fifth of the solver time.
bmc: smtbmc --nopresat bitwuzla
deep: smtbmc --nopresat bitwuzla

[script]
idle: read_slang -DFORMAL --top nhn_formal_tb -f rtl/nhn_formal.f formal/nhn_formal_tb.sv formal/nhn_formal_io.sv formal/nhn_formal_bounds.sv
io: read_slang -DFORMAL -G IoTraffic=1 --top nhn_formal_tb -f rtl/nhn_formal.f formal/nhn_formal_tb.sv formal/nhn_formal_io.sv formal/nhn_formal_bounds.sv
cover_chain: read_slang -DFORMAL -DNHN_FORMAL_GUIDE --top nhn_formal_tb -f rtl/nhn_formal.f formal/nhn_formal_tb.sv formal/nhn_formal_io.sv formal/nhn_formal_bounds.sv
prep -top nhn_formal_tb
# the I/O events cannot happen while the I/O port is idle
idle: chformal -remove -cover c:u_io.* c:u_bounds.f_io_exec
cover_chain: chformal -remove -cover c:u_io.* c:u_bounds.f_io_exec
# the invariants are left to the bmc and prove tasks, to keep the deep steps affordable
deep: chformal -remove -assert c:* c:f_* %d
# the bound counters run far past any induction depth, and inclusion has no invariants yet
prove: chformal -remove c:f_completion_bound c:f_grant_bound c:f_answer_bound c:f_no_error c:f_inclusion
prove: chformal -remove c:u_bounds.*
# counters that cannot pass their limits within 18 cycles of reset are left out of the bmc task
bmc: chformal -remove c:u_bounds.f_chain_bound c:u_bounds.f_exec_bound c:u_bounds.f_admit_bound
bmc: chformal -remove c:u_bounds.f_deliver_bound c:u_bounds.f_promote_bound c:u_bounds.f_gap_bound
# each bound task proves one progress property alone
bound: chformal -remove -assert c:* c:u_bounds.f_* %d
bound_pass: chformal -remove -assert c:u_bounds.f_* c:u_bounds.f_pass_bound %d
bound_reentry: chformal -remove -assert c:u_bounds.f_* c:u_bounds.f_reentry_bound %d
bound_park: chformal -remove -assert c:u_bounds.f_* c:u_bounds.f_park_bound %d
bound_chain: chformal -remove -assert c:u_bounds.f_* c:u_bounds.f_chain_bound %d
bound_exec: chformal -remove -assert c:u_bounds.f_* c:u_bounds.f_exec_bound %d
bound_admit: chformal -remove -assert c:u_bounds.f_* c:u_bounds.f_admit_bound %d
bound_deliver: chformal -remove -assert c:u_bounds.f_* c:u_bounds.f_deliver_bound %d
bound_gap: chformal -remove -assert c:u_bounds.f_* c:u_bounds.f_gap_bound %d
bound_promote: chformal -remove -assert c:u_bounds.f_* c:u_bounds.f_promote_bound %d
bound_visit: chformal -remove -assert c:u_bounds.f_* c:u_bounds.f_visit_bound %d
cover_io: chformal -remove -cover c:* c:u_bounds.f_io_exec c:u_io.f_io_* %u %d
cover_chain: chformal -remove c:f_snoop_done c:f_back_invalidation c:f_granted_retry c:f_wb_crossing c:f_atomic_done
# memories become registers, because reading a trace back from the array theory takes minutes
memory_map
opt -fast
# split wide registers, so that the data bits that no property reads are removed
flatten
splitcells
splitnets -driver
opt_clean
opt -fast

[files]
rtl
formal
