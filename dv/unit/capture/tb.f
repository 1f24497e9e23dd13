-f rtl/common/common.f
-f rtl/capture/capture.f
-f formal/fe_bound/capture.f
dv/unit/capture/tb_capture.sv
