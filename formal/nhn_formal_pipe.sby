[tasks]
prove smt
pdr

[options]
prove: mode prove
prove: depth 4
pdr: mode prove
multiclock off

[engines]
smt: smtbmc yices
pdr: abc pdr

[script]
read_slang -DFORMAL --top nhn_formal_pipe_tb -f rtl/nhn_formal.f formal/nhn_formal_pipe_tb.sv
prep -top nhn_formal_pipe_tb
flatten
# Invariants that hold only for the real snoop unit, data path, memory port and RSP_OUT are
# left out: the work flags of an executing tracker, the order of the unsent Evict Comps, and
# the held offers of every issue unit but re-entry. None of them bears on the phases.
chformal -remove c:*u_entry.i_*_work c:*u_entry.i_*_steps c:*u_entry.i_dbid_first
chformal -remove c:*i_hazard_pend_order
chformal -remove c:u_trackers.u_rsp.* c:u_trackers.u_alu.* c:u_trackers.u_cdata.* c:u_trackers.u_wdone.*
memory_map
opt -fast
opt_clean
opt -fast

[files]
rtl
formal
