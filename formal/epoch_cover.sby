[options]
mode cover
depth 42

[engines]
smtbmc yices

[script]
read_slang -D CHF_FORMAL -f rtl/chf_formal.f fv_epoch.sv --top fv_epoch
prep -top fv_epoch

[files]
rtl ../rtl
fv_epoch.sv
