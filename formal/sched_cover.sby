[options]
mode cover
depth 16

[engines]
smtbmc yices

[script]
read_slang -D CHF_FORMAL -D FV_SCHED_T -f rtl/chf_formal.f fv_sched.sv --top fv_sched
memory_map
prep -top fv_sched

[files]
rtl ../rtl
fv_sched.sv
