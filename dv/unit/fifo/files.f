dv/unit/fifo/fifo_checker.sv
dv/unit/fifo/tb_fifo.sv
