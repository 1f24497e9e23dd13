rtl/capture/mrj_capture.sv
