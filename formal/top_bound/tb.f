+incdir+formal
-f rtl/formal.f
formal/top_bound/mrj_formal_top.sv
formal/top_bound/tb_formal_top.sv
