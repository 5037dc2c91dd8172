dv/unit/recip/tb_recip.sv
