+define+MRJ_TRK_CHANNELS=8
+define+MRJ_TRK_LANES=20
-f rtl/trk/trk_pkg.f
