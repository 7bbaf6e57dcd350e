+define+SM_RAM_MACROS
-F ../rtl/build_reduced.f
-F ../rtl/macros/sm_macros.f
