-f rtl/trk_formal.f
dv/trk_tb/tb_trk_top.sv
