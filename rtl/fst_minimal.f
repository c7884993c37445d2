-f rtl/fst_core.f
