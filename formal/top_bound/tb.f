+incdir+formal
-f rtl/formal.f
formal/top_bound/mrj_formal_top.sv
-f formal/ctrl_bound/bind.f
-f formal/be_bound/top.f
formal/top_bound/tb_formal_top.sv
