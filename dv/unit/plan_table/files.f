-f rtl/control.f
