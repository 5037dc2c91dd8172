[options]
mode cover
depth 16

[engines]
smtbmc yices

[script]
read_slang -D CHF_FORMAL -f rtl/chf_formal.f fv_decide_ind.sv --top fv_decide_ind
prep -top fv_decide_ind

[files]
rtl ../rtl
fv_decide_ind.sv
