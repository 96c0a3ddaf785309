[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 14
cover: vcd off
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL --top nhn_formal_tb -f rtl/nhn_formal.f formal/nhn_formal_tb.sv
prep -top nhn_formal_tb

[files]
rtl
formal
