[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D CHF_FORMAL -f rtl/chf_formal.f fv_fold.sv --top fv_fold
prep -top fv_fold

[files]
rtl ../rtl
fv_fold.sv
