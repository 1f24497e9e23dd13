+incdir+formal
+incdir+formal/be_bound
formal/be_bound/mrj_be_reader_check.sv
formal/be_bound/mrj_be_bind_reader.sv
