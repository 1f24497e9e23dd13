+define+MRJ_TRK_CHANNELS=64
+define+MRJ_TRK_LANES=20
-f rtl/common/common.f
-f rtl/trk/trk_pkg.f
-f rtl/trk/corr/trk_corr.f
-f rtl/trk/loops/trk_loops.f
-f rtl/trk/input/trk_input.f
-f rtl/trk/seq/trk_seq.f
-f rtl/trk/codegen/trk_codegen.f
-f rtl/trk/sync/trk_sync.f
-f rtl/trk/ctrl/trk_ctrl.f
-f rtl/trk/top/trk_top.f
