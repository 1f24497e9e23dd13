-f rtl/formal.f
-f formal/ctrl_bound/bind.f
dv/unit/ctrl/tb_top_smoke.sv
