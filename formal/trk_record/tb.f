+define+MRJ_TRK_CHANNELS=4
+define+MRJ_TRK_LANES=2
-f rtl/common/common.f
-f rtl/trk/trk_pkg.f
-f rtl/trk/sync/trk_sync.f
-f formal/trk_record/bind.f
formal/trk_record/tb_formal_trk_sync.sv
