dv/tb/tb_top.sv
