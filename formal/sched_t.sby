[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D CHF_FORMAL -D FV_SCHED_T -f rtl/chf_formal.f fv_sched.sv --top fv_sched
chformal -remove -cover
chformal -assert2assume fv_sched/u_sched.* fv_sched/l_flight fv_sched/l_credits
prep -top fv_sched

[files]
rtl ../rtl
fv_sched.sv
