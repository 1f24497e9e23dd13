-f formal/fe_bound/top.f
-f formal/ctrl_bound/bind.f
-f formal/be_bound/top.f
dv/tb/tb_top.sv
