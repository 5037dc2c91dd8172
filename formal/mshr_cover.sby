[options]
mode cover
depth 16

[engines]
smtbmc yices

[script]
read_slang -D CHF_FORMAL -f rtl/chf_formal.f fv_mshr.sv --top fv_mshr
prep -top fv_mshr

[files]
rtl ../rtl
fv_mshr.sv
