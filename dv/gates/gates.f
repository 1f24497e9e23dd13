+incdir+rtl/common
rtl/common/mrj_pkg.sv
dv/gates/mrj_sram_model.sv
