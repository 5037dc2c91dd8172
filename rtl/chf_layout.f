+define+CHF_BUILD_LAYOUT
-f rtl/chf_core.f
-f rtl/macros.f
