[options]
mode cover
depth 28

[engines]
smtbmc yices

[script]
read_slang -D CHF_FORMAL -f rtl/chf_formal.f fv_fold.sv --top fv_fold
memory_map
prep -top fv_fold

[files]
rtl ../rtl
fv_fold.sv
