-f rtl/decode.f
