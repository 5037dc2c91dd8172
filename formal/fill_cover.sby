[options]
mode cover
depth 12

[engines]
smtbmc yices

[script]
read_slang -D CHF_FORMAL -f rtl/chf_formal.f fv_fill.sv --top fv_fill
prep -top fv_fill

[files]
rtl ../rtl
fv_fill.sv
