+define+MRJ_BRANCHES=8
+define+MRJ_MAX_SEGS=4
+define+MRJ_CAP_SAMPLES=4096
+incdir+rtl/common
+incdir+formal
rtl/common/mrj_pkg.sv
rtl/common/mrj_ram_sp_mask.sv
rtl/codegen/mrj_codegen_residue.sv
formal/residue/mrj_formal_residue.sv
formal/residue/tb_formal_residue.sv
