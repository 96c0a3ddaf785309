[tasks]
bmc
cover
deep

[options]
bmc: mode bmc
bmc: depth 18
cover: mode cover
cover: depth 30
deep: mode bmc
deep: depth 30
vcd off
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL --top nhn_formal_tb -f rtl/nhn_formal.f formal/nhn_formal_tb.sv
prep -top nhn_formal_tb
# memories become registers, because bitwuzla takes minutes to read a trace back from arrays
memory_map
opt -fast

[files]
rtl
formal
