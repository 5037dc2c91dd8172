[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D CHF_FORMAL --blackboxed-module chf_mul --blackboxed-module chf_sqrt --blackboxed-module chf_recip --blackboxed-module chf_recip_quotient --blackboxed-module chf_recip_seed -f rtl/chf_formal.f fv_cone.sv --top fv_cone
cutpoint -blackbox
chformal -remove fv_cone/u_cone.f_t_never_decreases fv_cone/u_cone.f_middle_t fv_cone/u_cone.f_split_t fv_cone/u_cone.f_root_t fv_cone/u_cone.f_last_t
prep -top fv_cone

[files]
rtl ../rtl
fv_cone.sv
