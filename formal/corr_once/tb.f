+define+MRJ_BRANCHES=8
+define+MRJ_MAX_SEGS=4
+define+MRJ_CAP_SAMPLES=4096
+incdir+formal
-f rtl/common/common.f
-f rtl/corr/corr.f
formal/fe_bound/mrj_fe_corr_checks.sv
formal/corr_once/mrj_formal_corr.sv
formal/corr_once/tb_formal_corr.sv
