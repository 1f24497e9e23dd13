+incdir+rtl/common
rtl/common/mrj_pkg.sv
rtl/common/mrj_rst_sync.sv
rtl/common/mrj_ram_sp_mask.sv
rtl/common/mrj_ram_sp.sv
