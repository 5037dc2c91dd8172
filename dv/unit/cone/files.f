dv/unit/cone/tb_cone.sv
