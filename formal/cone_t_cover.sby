[options]
mode cover
depth 52

[engines]
smtbmc yices

[script]
read_slang -D CHF_FORMAL --blackboxed-module chf_mul --blackboxed-module chf_sqrt --blackboxed-module chf_recip --blackboxed-module chf_recip_quotient --blackboxed-module chf_recip_seed -f rtl/chf_formal.f fv_cone.sv --top fv_cone
cutpoint -blackbox
chformal -remove -cover fv_cone/c_* fv_cone/c_writeback_* %d
prep -top fv_cone

[files]
rtl ../rtl
fv_cone.sv
