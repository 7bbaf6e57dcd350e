+define+SM_RAM_MACROS
-F ../rtl/build_min.f
-F ../rtl/macros/sm_macros.f
