-f rtl/trk_product.f
dv/trk_tb/tb_trk_top.sv
