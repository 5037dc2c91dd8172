[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D CHF_FORMAL -f rtl/chf_formal.f fv_turn_end.sv --top fv_turn_end
prep -top fv_turn_end

[files]
rtl ../rtl
fv_turn_end.sv
