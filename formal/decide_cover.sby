[options]
mode cover
depth 12

[engines]
smtbmc yices

[script]
read_slang -D CHF_FORMAL -f rtl/chf_formal.f fv_decide.sv --top fv_decide
prep -top fv_decide

[files]
rtl ../rtl
fv_decide.sv
