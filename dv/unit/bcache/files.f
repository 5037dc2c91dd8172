dv/unit/bcache/bcache_scenario.sv
dv/unit/bcache/bcache_progress.sv
dv/unit/bcache/tb_bcache.sv
