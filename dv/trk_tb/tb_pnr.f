-f rtl/trk_pnr.f
dv/trk_tb/tb_trk_top.sv
