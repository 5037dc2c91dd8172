+define+CHF_BUILD_STRIPPED
-f rtl/chf_core.f
-f rtl/macros.f
