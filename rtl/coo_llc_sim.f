-f rtl/coo_llc.f
-f rtl/ram/models.f
-f rtl/coo_llc_chk.f
