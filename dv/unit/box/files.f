dv/unit/box/tb_box.sv
