+incdir+rtl/common
rtl/codegen/mrj_codegen_lfsr.sv
rtl/codegen/mrj_codegen_residue.sv
rtl/trk/codegen/mrj_trk_codegen_ahead.sv
rtl/trk/codegen/mrj_trk_codegen_advance.sv
rtl/trk/codegen/mrj_trk_codegen_seek.sv
rtl/trk/codegen/mrj_trk_codegen_stream.sv
rtl/trk/codegen/mrj_trk_codegen_direct.sv
rtl/trk/codegen/mrj_trk_codegen_order.sv
rtl/trk/codegen/mrj_trk_codegen_memory.sv
rtl/trk/codegen/mrj_trk_codegen_tables.sv
rtl/trk/codegen/mrj_trk_codegen.sv
