-f rtl/common/common.f
-f rtl/capture/capture.f
dv/unit/capture/tb_capture.sv
