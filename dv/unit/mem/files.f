dv/unit/mem/tb_mem.sv
