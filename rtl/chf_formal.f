+define+CHF_BUILD_FORMAL
-f rtl/chf_core.f
-f rtl/macros.f
