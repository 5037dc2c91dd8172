[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D CHF_FORMAL -f rtl/chf_formal.f fv_sched.sv --top fv_sched
prep -top fv_sched

[files]
rtl ../rtl
fv_sched.sv
