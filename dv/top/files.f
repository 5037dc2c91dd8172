+incdir+dv/tb
dv/tb/chf_tb_if.sv
dv/tb/chf_turn_bound_pkg.sv
dv/tb/chf_tb_pkg.sv
dv/tb/chf_axi_checker.sv
dv/tb/chf_axil_checker.sv
dv/top/tb_chf_top.sv
dv/tb/chf_probe.sv
dv/tb/chf_perf_probe.sv
