dv/unit/result/tb_result.sv
