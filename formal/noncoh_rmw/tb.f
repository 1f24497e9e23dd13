+define+MRJ_BRANCHES=8
+define+MRJ_MAX_SEGS=4
+define+MRJ_CAP_SAMPLES=4096
+incdir+formal
-f rtl/common/common.f
-f rtl/noncoh/noncoh.f
formal/noncoh_rmw/mrj_formal_noncoh.sv
formal/noncoh_rmw/tb_formal_noncoh.sv
