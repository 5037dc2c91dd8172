dv/unit/xform/tb_xform.sv
