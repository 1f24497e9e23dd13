-f rtl/common/common.f
-f rtl/capture/capture.f
-f rtl/wipeoff/wipeoff.f
-f rtl/codegen/codegen.f
-f rtl/corr/corr.f
-f rtl/fft/fft.f
-f rtl/noncoh/noncoh.f
-f rtl/ctrl/ctrl.f
-f rtl/top/top.f
