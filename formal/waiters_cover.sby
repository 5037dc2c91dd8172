[options]
mode cover
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D CHF_FORMAL -f rtl/chf_formal.f fv_waiters.sv --top fv_waiters
prep -top fv_waiters

[files]
rtl ../rtl
fv_waiters.sv
