dv/unit/min_tree/min_tree_checker.sv
dv/unit/min_tree/tb_min_tree.sv
