dv/unit/bcache/tb_bcache.sv
