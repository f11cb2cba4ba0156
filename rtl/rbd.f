-f rtl/common.f
-f rtl/control.f
-f rtl/decode.f
-f rtl/demod.f
-f rtl/detect.f
-f rtl/output.f
-f rtl/ldpc.f
-f rtl/top.f
