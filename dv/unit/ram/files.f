dv/unit/ram/ram_sp_checker.sv
dv/unit/ram/ram_1r1w_checker.sv
dv/unit/ram/tb_ram.sv
