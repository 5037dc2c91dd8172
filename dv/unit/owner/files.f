dv/unit/bcache/bcache_owner_case.sv
dv/unit/owner/tb_owner.sv
