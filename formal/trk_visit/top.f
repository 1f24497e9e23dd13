-f rtl/trk_formal.f
-f formal/trk_visit/bind.f
-f formal/trk_record/bind.f
-f formal/trk_pending/bind.f
-f formal/trk_interval/bind.f
dv/trk_tb/tb_trk_top.sv
