-f rtl/output.f
