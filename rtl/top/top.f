rtl/top/mrj_top.sv
