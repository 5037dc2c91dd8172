dv/unit/delay/delay_checker.sv
dv/unit/delay/tb_delay.sv
