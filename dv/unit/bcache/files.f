dv/unit/bcache/bcache_scenario.sv
dv/unit/bcache/bcache_owner_case.sv
dv/unit/bcache/tb_bcache.sv
