+define+MRJ_BRANCHES=8
+define+MRJ_MAX_SEGS=4
+define+MRJ_CAP_SAMPLES=4096
-f rtl/rtl.f
