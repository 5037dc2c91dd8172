+define+CHF_BUILD_FULL
-f rtl/chf_core.f
-f rtl/macros.f
