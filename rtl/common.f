rtl/common/chf_reset_sync.sv
rtl/common/chf_ram_sp.sv
rtl/common/chf_ram_1r1w.sv
rtl/common/chf_fifo.sv
rtl/common/chf_delay.sv
rtl/common/chf_delay_masked.sv
rtl/common/chf_min_tree.sv
rtl/common/chf_min2_tree.sv
rtl/common/chf_mul.sv
rtl/common/chf_recip_seed.sv
rtl/common/chf_recip_quotient.sv
rtl/common/chf_recip.sv
rtl/common/chf_sqrt.sv
