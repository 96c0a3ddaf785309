[tasks]
one_active pipe
one_active_pdr pipe
one_active_cover pipe
rule_offer
rule_walk

[options]
one_active: mode prove
one_active: depth 2
one_active_pdr: mode prove
one_active_cover: mode cover
one_active_cover: depth 22
rule_offer: mode prove
rule_offer: depth 2
rule_walk: mode prove
rule_walk: depth 2
multiclock off

[engines]
one_active: smtbmc bitwuzla
one_active_pdr: abc pdr
one_active_cover: smtbmc bitwuzla
rule_offer: smtbmc yices
rule_walk: smtbmc yices

[script]
pipe: read_slang -DFORMAL --top nhn_formal_pipe_tb -f rtl/nhn_formal.f formal/nhn_formal_pipe_tb.sv
rule_offer: read_slang -DFORMAL --top nhn_ingress_slots -f rtl/nhn_formal.f formal/nhn_formal_reset.sv formal/nhn_formal_offer_rule.sv
rule_walk: read_slang -DFORMAL --top nhn_connect -f rtl/nhn_formal.f formal/nhn_formal_reset.sv formal/nhn_formal_walk_rule.sv
pipe: prep -top nhn_formal_pipe_tb
rule_offer: prep -top nhn_ingress_slots
rule_walk: prep -top nhn_connect
flatten
# Invariants that hold only for the real snoop unit, data path, memory port and RSP_OUT are
# left out: the work flags of an executing tracker, the order of the unsent Evict Comps, and
# the held offers of every issue unit but re-entry. None of them bears on the phases.
pipe: chformal -remove c:*u_entry.i_*_work c:*u_entry.i_*_steps c:*u_entry.i_dbid_first
pipe: chformal -remove c:*i_hazard_pend_order
pipe: chformal -remove c:u_trackers.u_rsp.* c:u_trackers.u_alu.* c:u_trackers.u_cdata.* c:u_trackers.u_wdone.*
# PDR is given the property alone and finds its own invariants
one_active_pdr: chformal -remove -assert c:* c:f_one_active %d
one_active_cover: chformal -remove -assert c:*
memory_map
opt -fast
opt_clean
opt -fast

[files]
rtl
formal
