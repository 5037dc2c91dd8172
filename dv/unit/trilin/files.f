dv/unit/trilin/tb_trilin.sv
