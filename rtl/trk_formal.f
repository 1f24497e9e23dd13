+define+MRJ_TRK_CHANNELS=4
+define+MRJ_TRK_LANES=2
-f rtl/trk/trk_pkg.f
