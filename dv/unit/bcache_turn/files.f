dv/unit/bcache/bcache_progress.sv
dv/unit/bcache_turn/tb_bcache_turn.sv
