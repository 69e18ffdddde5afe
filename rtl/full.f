-f rtl/slv.f
