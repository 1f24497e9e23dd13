+define+MRJ_BRANCHES=32
+define+MRJ_MAX_SEGS=64
+define+MRJ_CAP_SAMPLES=65536
-f rtl/rtl.f
