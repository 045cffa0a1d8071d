-F rtl/cbm_large.f
-F rtl/cbm_models.f
