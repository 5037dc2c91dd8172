dv/unit/epoch/tb_epoch.sv
