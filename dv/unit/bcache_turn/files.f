+incdir+dv/unit/bcache
dv/tb/chf_turn_bound_pkg.sv
dv/unit/bcache/bcache_progress.sv
dv/unit/bcache_turn/tb_bcache_turn.sv
