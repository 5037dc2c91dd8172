dv/unit/bcache/bcache_scenario.sv
dv/unit/bcache/tb_bcache.sv
