-f rtl/detect.f
