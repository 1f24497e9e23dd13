-f rtl/formal.f
dv/unit/ctrl/tb_top_smoke.sv
