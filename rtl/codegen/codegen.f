rtl/codegen/mrj_codegen_lfsr.sv
rtl/codegen/mrj_codegen_mod.sv
rtl/codegen/mrj_codegen_stream.sv
rtl/codegen/mrj_codegen_residue.sv
rtl/codegen/mrj_codegen_memcode.sv
rtl/codegen/mrj_codegen_line.sv
rtl/codegen/mrj_codegen_window.sv
rtl/codegen/mrj_codegen.sv
