dv/unit/rayq/tb_rayq.sv
