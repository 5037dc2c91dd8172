[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang -D CHF_FORMAL -f rtl/chf_formal.f fv_decide_ind.sv --top fv_decide_ind
prep -top fv_decide_ind

[files]
rtl ../rtl
fv_decide_ind.sv
