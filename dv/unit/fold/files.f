dv/unit/fold/tb_fold.sv
